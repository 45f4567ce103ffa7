// Prep, coefficient store and detector against the reference model
module tb_mimo;
  import dvr_pkg::*;

  parameter int NUM_CHAINS = 4;
  parameter int NUM_STREAMS = 4;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int SYMBOLS = 2;
  localparam real SINR_DB_TOL = 0.5;
  localparam real FILTER_TOL = 0.01;
  localparam real CANCEL_TOL = 0.01;
  localparam real SOFT_TOL = 0.01;
  localparam real SOFT_TOL_RANDOM = 0.05;
  localparam real BAND_SINR_MAX = 4.0;
  localparam real CANCEL_ONE = 1024.0;
  localparam real CANCEL_MAX = 32.0;
  localparam real SINR_MAX = 4095.9375;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  dvr_chmat_if #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) chmat ();
  dvr_coef_if #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) coef ();
  dvr_soft_if symbols ();

  logic y_valid;
  logic y_ready;
  bin_t [NUM_CHAINS-1:0] y_data;
  logic [SC_IDX_W-1:0] y_subcarrier;
  logic y_last;
  logic [TAG_W-1:0] y_tag;
  logic [STREAM_W-1:0] y_nss_m1;
  modulation_e y_modulation;
  logic [PHASE_W-1:0] y_phase;
  logic [PHASE_W-1:0] y_ramp;
  logic sinr_mean_valid;
  logic [NUM_STREAMS-1:0][SINR_W-1:0] sinr_mean;
  logic [TAG_W-1:0] sinr_mean_tag;

  dvr_mimo_prep #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_prep (
      .clk  (clk),
      .rst_n(rst_n),
      .chmat(chmat),
      .coef (coef)
  );

  dvr_coef_store #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_store (
      .clk  (clk),
      .rst_n(rst_n),
      .coef (coef)
  );

  dvr_mimo_det #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_det (
      .clk(clk),
      .rst_n(rst_n),
      .y_valid(y_valid),
      .y_ready(y_ready),
      .y_data(y_data),
      .y_subcarrier(y_subcarrier),
      .y_last(y_last),
      .y_tag(y_tag),
      .nss_m1(y_nss_m1),
      .modulation(y_modulation),
      .phase(y_phase),
      .ramp(y_ramp),
      .coef(coef),
      .soft_out(symbols),
      .sinr_mean_valid(sinr_mean_valid),
      .sinr_mean(sinr_mean),
      .sinr_mean_tag(sinr_mean_tag)
  );

  typedef struct {
    int pkt;
    int sc;
    int last;
    int nss_m1;
    int bf;
    int nv;
    int h[NUM_STREAMS][NUM_CHAINS][2];
  } chmat_t;

  typedef struct {
    int  order;
    int  amb;
    int  well;
    int  band;
    real sinr;
    real f[NUM_CHAINS][2];
    real c[NUM_STREAMS][2];
  } row_t;

  typedef struct {
    int pkt;
    int sym;
    int sc;
    int last;
    int nss_m1;
    int nbpsc;
    int phase;
    int ramp;
    int y[NUM_CHAINS][2];
  } ysym_t;

  typedef struct {
    int  pkt;
    int  sym;
    int  sc;
    int  step;
    int  stream;
    int  risky;
    int  well;
    int  band;
    real re;
    real im;
    real sinr;
  } soft_t_exp;

  chmat_t chmats[$];
  row_t rows[int];
  ysym_t ysyms[$];
  soft_t_exp softs[$];
  int packets = 0;
  int cycles = 0;
  int stall_permille;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  function automatic int row_key(int pkt, int sc, int step);
    return pkt * 1000 + sc * 10 + step;
  endfunction

  function automatic real db(real value);
    return 10.0 * $log10(value);
  endfunction

  // The model's soft values as the 16-bit soft format can hold them
  function automatic real clip_soft(real value);
    if (value > 32767.0 / 4096.0) return 32767.0 / 4096.0;
    if (value < -8.0) return -8.0;
    return value;
  endfunction

  function automatic real absr(real value);
    return value < 0 ? -value : value;
  endfunction

  // Stimulus and expected values
  initial begin
    string dir;
    int fd;
    if (!$value$plusargs("outdir=%s", dir)) dir = ".";
    if (!$value$plusargs("stall=%d", stall_permille)) stall_permille = 0;
    fd = $fopen({dir, "/chmat.txt"}, "r");
    if (fd == 0) fail("cannot open chmat.txt");
    while (!$feof(
        fd
    )) begin
      chmat_t m;
      if ($fscanf(fd, "%d %d %d %d %d %d", m.pkt, m.sc, m.last, m.nss_m1, m.bf, m.nv) != 6) break;
      for (int s = 0; s < NUM_STREAMS; s++)
      for (int c = 0; c < NUM_CHAINS; c++) void'($fscanf(fd, "%d %d", m.h[s][c][0], m.h[s][c][1]));
      chmats.push_back(m);
      if (m.pkt + 1 > packets) packets = m.pkt + 1;
    end
    $fclose(fd);
    fd = $fopen({dir, "/rows.txt"}, "r");
    if (fd == 0) fail("cannot open rows.txt");
    while (!$feof(
        fd
    )) begin
      row_t r;
      int pkt, sc, step;
      if ($fscanf(
              fd, "%d %d %d %d %d %d %d %f", pkt, sc, step, r.order, r.amb, r.well, r.band, r.sinr
          ) != 8)
        break;
      for (int c = 0; c < NUM_CHAINS; c++) void'($fscanf(fd, "%f %f", r.f[c][0], r.f[c][1]));
      for (int s = 0; s < NUM_STREAMS; s++) void'($fscanf(fd, "%f %f", r.c[s][0], r.c[s][1]));
      rows[row_key(pkt, sc, step)] = r;
    end
    $fclose(fd);
    fd = $fopen({dir, "/ysym.txt"}, "r");
    if (fd == 0) fail("cannot open ysym.txt");
    while (!$feof(
        fd
    )) begin
      ysym_t v;
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d",
              v.pkt,
              v.sym,
              v.sc,
              v.last,
              v.nss_m1,
              v.nbpsc,
              v.phase,
              v.ramp
          ) != 8)
        break;
      for (int c = 0; c < NUM_CHAINS; c++) void'($fscanf(fd, "%d %d", v.y[c][0], v.y[c][1]));
      ysyms.push_back(v);
    end
    $fclose(fd);
    fd = $fopen({dir, "/soft.txt"}, "r");
    if (fd == 0) fail("cannot open soft.txt");
    while (!$feof(
        fd
    )) begin
      soft_t_exp e;
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %f %f %f",
              e.pkt,
              e.sym,
              e.sc,
              e.step,
              e.stream,
              e.risky,
              e.well,
              e.band,
              e.re,
              e.im,
              e.sinr
          ) != 11)
        break;
      softs.push_back(e);
    end
    $fclose(fd);
    if (chmats.size() == 0 || softs.size() == 0) fail("empty stimulus");
    $display("%0d packets, %0d subcarriers, %0d soft symbols", packets, chmats.size(),
             softs.size());
  end

  // Row monitor
  int current_pkt = 0;
  int current_nss = 1;
  int rows_checked = 0;
  int rows_expected = 0;
  int rows_of_sc[NUM_DATA_SC];
  int accept_cycle[NUM_DATA_SC];
  int prep_latency_min = 1 << 30;
  int prep_latency_max = 0;
  int order_skipped = 0;
  int sinr_checked = 0;
  int band_rows = 0;
  real sinr_err_max = 0.0;
  real filter_err_max = 0.0;
  real cancel_err_max = 0.0;
  real hw_sinr_of[NUM_DATA_SC][NUM_STREAMS];
  int hw_sinr_code[NUM_DATA_SC][NUM_STREAMS];

  always @(posedge clk) begin
    if (rst_n && coef.wr_valid) begin
      int sc, step, key;
      row_t e;
      real hw_sinr, fnorm, ferr, scale;
      sc   = int'(coef.wr_addr) / current_nss;
      step = int'(coef.wr_addr) % current_nss;
      key  = row_key(current_pkt, sc, step);
      if (!rows.exists(key))
        fail($sformatf("unexpected row pkt %0d addr %0d", current_pkt, coef.wr_addr));
      e = rows[key];
      hw_sinr = real'(coef.wr_row.sinr) / 16.0;
      if (!e.amb && int'(coef.wr_row.stream) != e.order)
        fail($sformatf(
             "pkt %0d sc %0d step %0d: stream %0d, model %0d",
             current_pkt,
             sc,
             step,
             coef.wr_row.stream,
             e.order
             ));
      if (e.amb) order_skipped++;
      hw_sinr_of[sc][coef.wr_row.stream]   = hw_sinr;
      hw_sinr_code[sc][coef.wr_row.stream] = int'(coef.wr_row.sinr);
      if (e.well && !e.amb && e.sinr >= 1.0) begin
        real err;
        err = absr(db(hw_sinr) - db(e.sinr < SINR_MAX ? e.sinr : SINR_MAX));
        if (err > sinr_err_max) sinr_err_max = err;
        if (err > SINR_DB_TOL)
          fail($sformatf(
               "pkt %0d sc %0d step %0d: SINR %f, model %f", current_pkt, sc, step, hw_sinr, e.sinr
               ));
        sinr_checked++;
        scale = 2.0 ** (-real'(coef.wr_row.shift) - 12.0);
        fnorm = 0.0;
        ferr  = 0.0;
        for (int c = 0; c < NUM_CHAINS; c++) begin
          real dre, dim;
          dre = real'(coef.wr_row.filter[c].re) * scale - e.f[c][0];
          dim = real'(coef.wr_row.filter[c].im) * scale - e.f[c][1];
          ferr += dre * dre + dim * dim;
          fnorm += e.f[c][0] * e.f[c][0] + e.f[c][1] * e.f[c][1];
        end
        ferr = $sqrt(ferr / fnorm);
        if (ferr > filter_err_max) filter_err_max = ferr;
        if (ferr > FILTER_TOL)
          fail($sformatf("pkt %0d sc %0d step %0d: filter error %f", current_pkt, sc, step, ferr));
        for (int s = 0; s < NUM_STREAMS; s++) begin
          real cerr;
          cerr = absr(real'(coef.wr_row.cancel[s].re) / CANCEL_ONE - e.c[s][0]) +
              absr(real'(coef.wr_row.cancel[s].im) / CANCEL_ONE - e.c[s][1]);
          if (cerr > cancel_err_max && absr(e.c[s][0]) < CANCEL_MAX && absr(e.c[s][1]) < CANCEL_MAX)
            cancel_err_max = cerr;
          if (cerr > CANCEL_TOL) begin
            $display("hw (%f, %f) model (%f, %f) shift %0d sinr %f/%f",
                     real'(coef.wr_row.cancel[s].re) / CANCEL_ONE,
                     real'(coef.wr_row.cancel[s].im) / CANCEL_ONE, e.c[s][0], e.c[s][1],
                     coef.wr_row.shift, hw_sinr, e.sinr);
            for (int c = 0; c < NUM_CHAINS; c++)
            $display(
                "F hw %g %g model %g %g",
                real'(coef.wr_row.filter[c].re) * scale,
                real'(coef.wr_row.filter[c].im) * scale,
                e.f[c][0],
                e.f[c][1]
            );
          end
          if (absr(e.c[s][0]) >= CANCEL_MAX || absr(e.c[s][1]) >= CANCEL_MAX) cerr = 0.0;
          if (cerr > CANCEL_TOL)
            fail($sformatf(
                 "pkt %0d sc %0d step %0d: cancel %0d error %f", current_pkt, sc, step, s, cerr));
        end
      end
      if (e.band) begin
        band_rows++;
        if (e.sinr < 1.0 && hw_sinr > BAND_SINR_MAX)
          fail($sformatf(
               "pkt %0d sc %0d step %0d: near-singular SINR %f, model %f",
               current_pkt,
               sc,
               step,
               hw_sinr,
               e.sinr
               ));
      end
      rows_of_sc[sc]++;
      if (rows_of_sc[sc] == current_nss) begin
        int latency;
        latency = cycles - accept_cycle[sc];
        if (latency < prep_latency_min) prep_latency_min = latency;
        if (latency > prep_latency_max) prep_latency_max = latency;
      end
      rows_checked++;
    end
  end

  // The tag follows the row count, one cycle after the write
  logic wrote = 1'b0;
  always @(posedge clk) begin
    if (wrote && int'(coef.wr_tag) != current_pkt % 4) fail("row tag");
    wrote <= rst_n && coef.wr_valid;
  end

  // Channel driver, valid held high so that the accept spacing is the rate
  int prep_gap_min = 1 << 30;
  int prep_gap_max = 0;

  task automatic drive_chmat(int pkt);
    int last_accept;
    last_accept = -1;

    // Pilot subcarriers go to the tracker only and must leave no row
    for (int p = 0; p < NUM_PILOT_SC; p++) begin
      @(negedge clk);
      chmat.valid = 1'b1;
      chmat.pilot = 1'b1;
      chmat.subcarrier = SC_IDX_W'(NUM_DATA_SC + p);
      chmat.nss_m1 = STREAM_W'(NUM_STREAMS - 1);
      for (int s = 0; s < NUM_STREAMS; s++)
      for (int c = 0; c < NUM_CHAINS; c++) chmat.data[s][c] = $urandom;
      #1;
      while (!chmat.ready) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
    end

    foreach (chmats[i]) begin
      if (chmats[i].pkt != pkt) continue;
      @(negedge clk);
      chmat.valid = 1'b1;
      chmat.pilot = 1'b0;
      chmat.subcarrier = SC_IDX_W'(chmats[i].sc);
      chmat.last = chmats[i].last[0];
      chmat.tag = TAG_W'(pkt % 4);
      chmat.nss_m1 = STREAM_W'(chmats[i].nss_m1);
      chmat.beamformed = chmats[i].bf[0];
      chmat.noise_var = NOISE_W'(chmats[i].nv);
      for (int s = 0; s < NUM_STREAMS; s++)
      for (int c = 0; c < NUM_CHAINS; c++) begin
        chmat.data[s][c].re = CH_W'(chmats[i].h[s][c][0]);
        chmat.data[s][c].im = CH_W'(chmats[i].h[s][c][1]);
      end
      #1;
      while (!chmat.ready) begin
        @(negedge clk);
        #1;
      end
      accept_cycle[chmats[i].sc] = cycles;
      if (last_accept >= 0) begin
        if (cycles - last_accept < prep_gap_min) prep_gap_min = cycles - last_accept;
        if (cycles - last_accept > prep_gap_max) prep_gap_max = cycles - last_accept;
        if (cycles - last_accept != 2 * (chmats[i].nss_m1 + 1))
          fail($sformatf(
               "prep took a subcarrier after %0d cycles with %0d streams",
               cycles - last_accept,
               chmats[i].nss_m1 + 1
               ));
      end
      last_accept = cycles;
      @(posedge clk);
    end
    @(negedge clk);
    chmat.valid = 1'b0;
  endtask

  // Received vectors
  int y_accept_cycle[SYMBOLS][NUM_DATA_SC];

  task automatic drive_y(int pkt);
    foreach (ysyms[i]) begin
      if (ysyms[i].pkt != pkt) continue;
      @(negedge clk);
      y_valid = 1'b1;
      y_subcarrier = SC_IDX_W'(ysyms[i].sc);
      y_last = ysyms[i].last[0];
      y_tag = TAG_W'(pkt % 4);
      y_nss_m1 = STREAM_W'(ysyms[i].nss_m1);
      y_modulation = modulation_e'(ysyms[i].nbpsc);
      y_phase = PHASE_W'(ysyms[i].phase);
      y_ramp = PHASE_W'(ysyms[i].ramp);
      for (int c = 0; c < NUM_CHAINS; c++) begin
        y_data[c].re = BIN_W'(ysyms[i].y[c][0]);
        y_data[c].im = BIN_W'(ysyms[i].y[c][1]);
      end
      #1;
      while (!y_ready) begin
        @(negedge clk);
        #1;
      end
      y_accept_cycle[ysyms[i].sym][ysyms[i].sc] = cycles;
      @(posedge clk);
    end
    @(negedge clk);
    y_valid = 1'b0;
  endtask

  // Soft-symbol monitor
  int soft_index = 0;
  int soft_checked = 0;
  int soft_skipped = 0;
  int band_checked = 0;
  real soft_err_max = 0.0;
  real soft_err_random_max = 0.0;
  real band_soft_max = 0.0;
  int det_latency_min = 1 << 30;
  int det_latency_max = 0;
  int symbol_first[SYMBOLS];
  int symbol_last[SYMBOLS];
  int det_span_max = 0;

  always @(posedge clk) begin
    symbols.ready <= $urandom_range(999) >= stall_permille;
  end

  always @(posedge clk) begin
    if (rst_n && symbols.valid && symbols.ready) begin
      soft_t_exp e;
      real re, im, err;
      if (soft_index >= softs.size()) fail("more soft symbols than expected");
      e = softs[soft_index];
      e.re = clip_soft(e.re);
      e.im = clip_soft(e.im);
      if (e.pkt != current_pkt) fail("soft symbol of the wrong packet");
      if (int'(symbols.stream) != e.stream && !e.risky)
        fail($sformatf(
             "pkt %0d sym %0d sc %0d step %0d: stream %0d, model %0d",
             e.pkt,
             e.sym,
             e.sc,
             e.step,
             symbols.stream,
             e.stream
             ));
      if (int'(symbols.subcarrier) != e.sc) fail("soft subcarrier index");
      if (symbols.last != (e.sc == NUM_DATA_SC - 1 && e.step == current_nss - 1)) fail("soft last");
      if (int'(symbols.tag) != e.pkt % 4) fail("soft tag");
      if (int'(symbols.sinr) != hw_sinr_code[e.sc][symbols.stream])
        fail($sformatf(
             "pkt %0d sym %0d sc %0d step %0d stream %0d: SINR %0d, row %0d",
             e.pkt,
             e.sym,
             e.sc,
             e.step,
             symbols.stream,
             symbols.sinr,
             hw_sinr_code[e.sc][symbols.stream]
             ));
      re  = real'(symbols.data.re) / 4096.0;
      im  = real'(symbols.data.im) / 4096.0;
      err = absr(re - e.re) + absr(im - e.im);
      if (e.step == 0) begin
        int latency;
        latency = cycles - y_accept_cycle[e.sym][e.sc];
        if (e.sym > 0 && latency < det_latency_min) det_latency_min = latency;
        if (e.sym > 0 && latency > det_latency_max) det_latency_max = latency;
      end
      if (e.sc == 0 && e.step == 0) symbol_first[e.sym] = cycles;
      if (e.sc == NUM_DATA_SC - 1 && e.step == current_nss - 1) begin
        symbol_last[e.sym] = cycles;
        if (e.sym > 0 && symbol_last[e.sym] - symbol_first[e.sym] > det_span_max)
          det_span_max = symbol_last[e.sym] - symbol_first[e.sym];
        if (e.sym > 0 && stall_permille == 0 &&
            symbol_last[e.sym] - symbol_first[e.sym] != NUM_DATA_SC * current_nss - 1)
          fail($sformatf(
               "symbol took %0d cycles for %0d rows",
               symbol_last[e.sym] - symbol_first[e.sym] + 1,
               NUM_DATA_SC * current_nss
               ));
      end
      if (e.risky) begin
        soft_skipped++;
      end else if (e.band) begin
        real mag;
        mag = absr(e.re) + absr(e.im);
        if (absr(re) + absr(im) > band_soft_max) band_soft_max = absr(re) + absr(im);
        if (err > SOFT_TOL_RANDOM * (1.0 + mag))
          fail($sformatf(
               "pkt %0d sym %0d sc %0d step %0d: near-singular soft (%f, %f), model (%f, %f)",
               e.pkt,
               e.sym,
               e.sc,
               e.step,
               re,
               im,
               e.re,
               e.im
               ));
        band_checked++;
      end else if (e.well) begin
        if (err > soft_err_max) soft_err_max = err;
        if (err > SOFT_TOL)
          fail($sformatf(
               "pkt %0d sym %0d sc %0d step %0d: soft (%f, %f), model (%f, %f)",
               e.pkt,
               e.sym,
               e.sc,
               e.step,
               re,
               im,
               e.re,
               e.im
               ));
        soft_checked++;
      end else begin
        if (err > soft_err_random_max) soft_err_random_max = err;
        if (err > SOFT_TOL_RANDOM)
          fail($sformatf(
               "pkt %0d sym %0d sc %0d step %0d: soft (%f, %f), model (%f, %f)",
               e.pkt,
               e.sym,
               e.sc,
               e.step,
               re,
               im,
               e.re,
               e.im
               ));
        soft_checked++;
      end
      soft_index++;
    end
  end

  // Mean SINR per stream against the rows and the model
  int means_checked = 0;

  always @(posedge clk) begin
    if (rst_n && sinr_mean_valid) begin
      for (int s = 0; s < current_nss; s++) begin
        longint total;
        int expected;
        real model_mean;
        bit well;
        total = 0;
        model_mean = 0.0;
        well = 1'b1;
        for (int k = 0; k < NUM_DATA_SC; k++) begin
          total += hw_sinr_code[k][s];
          for (int step = 0; step < current_nss; step++) begin
            row_t e;
            e = rows[row_key(current_pkt, k, step)];
            if (e.order == s) begin
              model_mean += (e.sinr < SINR_MAX ? e.sinr : SINR_MAX) / NUM_DATA_SC;
              if (!e.well || e.amb) well = 1'b0;
            end
          end
        end
        expected = int'((total * 5461 + (1 << 17)) >>> 18);
        if (int'(sinr_mean[s]) != expected)
          fail($sformatf("mean SINR of stream %0d: %0d, rows give %0d", s, sinr_mean[s], expected));
        if (well && model_mean < SINR_MAX && absr(
                db(real'(sinr_mean[s]) / 16.0) - db(model_mean)
            ) > SINR_DB_TOL)
          fail($sformatf(
               "mean SINR of stream %0d: %f, model %f", s, real'(sinr_mean[s]) / 16.0, model_mean));
      end
      means_checked++;
    end
  end

  // Packet sequence
  initial begin
    chmat.valid = 1'b0;
    y_valid = 1'b0;
    #1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    for (int pkt = 0; pkt < packets; pkt++) begin
      int expected_soft;
      current_pkt = pkt;
      foreach (chmats[i]) if (chmats[i].pkt == pkt) current_nss = chmats[i].nss_m1 + 1;
      for (int k = 0; k < NUM_DATA_SC; k++) rows_of_sc[k] = 0;
      rows_expected += NUM_DATA_SC * current_nss;
      expected_soft = soft_index + SYMBOLS * NUM_DATA_SC * current_nss;
      fork
        drive_chmat(pkt);
        drive_y(pkt);
      join
      while (rows_checked < rows_expected || soft_index < expected_soft) @(posedge clk);
      repeat (4) @(posedge clk);
    end
    if (soft_index != softs.size()) fail("soft symbols missing");
    if (means_checked != packets * SYMBOLS) fail("mean SINR outputs missing");
    if (sinr_checked == 0 || soft_checked == 0) fail("nothing compared");
    $display(
        "rows %0d, SINR compared %0d, max SINR error %.3f dB, max filter error %.5f, max cancel error %.5f",
        rows_checked, sinr_checked, sinr_err_max, filter_err_max, cancel_err_max);
    $display("order ambiguous rows %0d, near-singular rows %0d", order_skipped, band_rows);
    $display(
        "soft compared %0d, skipped after a marginal decision %0d, max error %.5f well, %.5f random, near-singular %0d with max |z| %.3f",
        soft_checked, soft_skipped, soft_err_max, soft_err_random_max, band_checked, band_soft_max);
    $display("prep accept spacing %0d to %0d cycles, latency %0d to %0d cycles to the last row",
             prep_gap_min, prep_gap_max, prep_latency_min, prep_latency_max);
    $display("detector latency %0d to %0d cycles, longest symbol %0d cycles", det_latency_min,
             det_latency_max, det_span_max + 1);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES)
      fail($sformatf("watchdog: %0d rows, %0d soft symbols", rows_checked, soft_index));
  end

endmodule
