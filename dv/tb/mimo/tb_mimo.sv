// Prep, coefficient store, FD buffer and detector against the reference model
module tb_mimo;
  import dvr_pkg::*;

  parameter int NUM_CHAINS = 4;
  parameter int NUM_STREAMS = 4;

  localparam int PIPES = NUM_CHAINS / 2;
  localparam int SLOTS = 8;
  localparam int SLOT_W = 3;
  localparam int WATCHDOG_CYCLES = 1000000;
  localparam int MAX_SYMBOLS = 8;
  localparam int TRAIN_SYM = MAX_SYMBOLS - 1;
  localparam real SINR_DB_TOL = 0.5;
  localparam real FILTER_TOL = 0.01;
  localparam real CANCEL_TOL = 0.01;
  localparam real SOFT_TOL = 0.01;
  localparam real SOFT_TOL_RANDOM = 0.05;
  localparam real BAND_SINR_MAX = 4.0;
  localparam real CANCEL_ONE = 1024.0;
  localparam real CANCEL_MAX = 32.0;
  localparam real SINR_MAX = 4095.9375;
  localparam logic [BIN_IDX_W-1:0] PILOT_BIN[NUM_PILOT_SC] = '{6'd43, 6'd57, 6'd7, 6'd21};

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
  dvr_pkt_if pkt ();
  dvr_event_if slot_done ();
  dvr_event_if fd_overrun ();
  dvr_event_if boundary ();
  dvr_bin_if spectrum[PIPES] ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) chest_rd ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) track_rd ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) det_rd ();

  logic corr_valid;
  logic [TAG_W-1:0] corr_tag;
  sym_kind_e corr_kind;
  logic [SYM_W-1:0] corr_index;
  logic [PHASE_W-1:0] corr_phase;
  logic [PHASE_W-1:0] corr_ramp;
  logic sinr_mean_valid;
  logic [NUM_STREAMS-1:0][SINR_W-1:0] sinr_mean;
  logic [TAG_W-1:0] sinr_mean_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOTS-1:0] slot_full;
  logic [SLOTS-1:0][TAG_W+3+SYM_W+SLIP_W+EXP_W-1:0] slot_desc;
  logic slot_available;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLOT_W:0] free_count;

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

  dvr_fdbuf #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_fdbuf (
      .clk(clk),
      .rst_n(rst_n),
      .chain_mask({NUM_CHAINS{1'b1}}),
      .spectrum(spectrum),
      .chest_rd(chest_rd),
      .track_rd(track_rd),
      .det_rd(det_rd),
      .pkt(pkt),
      .boundary(boundary),
      .done(slot_done),
      .overrun(fd_overrun),
      .slot_full(slot_full),
      .slot_desc(slot_desc),
      .free_count(free_count),
      .slot_available(slot_available)
  );

  dvr_mimo_det #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_det (
      .clk(clk),
      .rst_n(rst_n),
      .slot_done(slot_done),
      .fd_rd(det_rd),
      .pkt(pkt),
      .corr_valid(corr_valid),
      .corr_tag(corr_tag),
      .corr_kind(corr_kind),
      .corr_index(corr_index),
      .corr_phase(corr_phase),
      .corr_ramp(corr_ramp),
      .coef(coef),
      .soft_out(symbols),
      .sinr_mean_valid(sinr_mean_valid),
      .sinr_mean(sinr_mean),
      .sinr_mean_tag(sinr_mean_tag)
  );


  typedef struct {
    int nss_m1;
    int mcs;
    int header;
    int data_symbols;
    int flush_after;
    int hdr_syms;
    int next_gap;
    int cut_sc;
    int cut_legacy;
    int twin;
  } packet_t;

  // A pass as prep took it, with the rows it still owes
  typedef struct {
    int id;
    int pkt;
    int legacy;
    int nss;
    int sent;
    int written;
    bit closed;
  } pass_t;

  typedef struct {
    int pkt;
    int legacy;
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
    int kind;
    int index;
    int nss_m1;
    int nbpsc;
    int phase;
    int ramp;
    int y[NUM_DATA_SC][NUM_CHAINS][2];
  } symbol_t;

  typedef struct {
    int  pkt;
    int  sym;
    int  legacy;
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

  packet_t packets[$];
  chmat_t chmats[$];
  row_t rows[int];
  symbol_t syms[int];
  int num_syms[int];
  soft_t_exp softs[$];
  int cycles = 0;
  int stall_permille;
  int pilots;
  int row_trace;
  int trace_fd = 0;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  function automatic int row_key(int pkt, int legacy, int sc, int step);
    return pkt * 2000 + legacy * 1000 + sc * 10 + step;
  endfunction

  function automatic int sym_key(int pkt, int sym);
    return pkt * MAX_SYMBOLS + sym;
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

  // Data subcarrier of each FFT bin, or -1, from the subcarrier map
  int sc_of_bin[FFT_SIZE];

  initial begin
    int d;
    d = 0;
    for (int b = 0; b < FFT_SIZE; b++) sc_of_bin[b] = -1;
    for (int k = -SC_MAX; k <= SC_MAX; k++) begin
      if (k == 0 || k == -21 || k == -7 || k == 7 || k == 21) continue;
      sc_of_bin[(k+FFT_SIZE)%FFT_SIZE] = d;
      d++;
    end
  end

  // Stimulus and expected values
  initial begin
    string dir;
    int fd;
    if (!$value$plusargs("outdir=%s", dir)) dir = ".";
    if (!$value$plusargs("stall=%d", stall_permille)) stall_permille = 0;
    if (!$value$plusargs("pilots=%d", pilots)) pilots = 1;
    if (!$value$plusargs("rowtrace=%d", row_trace)) row_trace = 0;
    if (!$value$plusargs("contend=%d", contend)) contend = 0;
    if (!$value$plusargs("flush_on_take=%d", flush_on_take)) flush_on_take = 0;
    fd = $fopen({dir, "/packets.txt"}, "r");
    if (fd == 0) fail("cannot open packets.txt");
    while (!$feof(
        fd
    )) begin
      packet_t p;
      int number;
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d",
              number,
              p.nss_m1,
              p.mcs,
              p.header,
              p.data_symbols,
              p.flush_after,
              p.hdr_syms,
              p.next_gap,
              p.cut_sc,
              p.cut_legacy,
              p.twin
          ) != 11)
        break;
      num_syms[packets.size()] = 0;
      packets.push_back(p);
    end
    $fclose(fd);
    fd = $fopen({dir, "/chmat.txt"}, "r");
    if (fd == 0) fail("cannot open chmat.txt");
    while (!$feof(
        fd
    )) begin
      chmat_t m;
      if ($fscanf(
              fd, "%d %d %d %d %d %d %d", m.pkt, m.legacy, m.sc, m.last, m.nss_m1, m.bf, m.nv
          ) != 7)
        break;
      for (int s = 0; s < NUM_STREAMS; s++)
      for (int c = 0; c < NUM_CHAINS; c++) void'($fscanf(fd, "%d %d", m.h[s][c][0], m.h[s][c][1]));
      chmats.push_back(m);
    end
    $fclose(fd);
    fd = $fopen({dir, "/rows.txt"}, "r");
    if (fd == 0) fail("cannot open rows.txt");
    while (!$feof(
        fd
    )) begin
      row_t r;
      int pkt, legacy, sc, step;
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %f",
              pkt,
              legacy,
              sc,
              step,
              r.order,
              r.amb,
              r.well,
              r.band,
              r.sinr
          ) != 9)
        break;
      for (int c = 0; c < NUM_CHAINS; c++) void'($fscanf(fd, "%f %f", r.f[c][0], r.f[c][1]));
      for (int s = 0; s < NUM_STREAMS; s++) void'($fscanf(fd, "%f %f", r.c[s][0], r.c[s][1]));
      rows[row_key(pkt, legacy, sc, step)] = r;
    end
    $fclose(fd);
    fd = $fopen({dir, "/ysym.txt"}, "r");
    if (fd == 0) fail("cannot open ysym.txt");
    while (!$feof(
        fd
    )) begin
      int pkt, sym, kind, index, sc, nss_m1, nbpsc, phase, ramp, key;
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d",
              pkt,
              sym,
              kind,
              index,
              sc,
              nss_m1,
              nbpsc,
              phase,
              ramp
          ) != 9)
        break;
      key = sym_key(pkt, sym);
      if (!syms.exists(key)) begin
        symbol_t v;
        v.kind = kind;
        v.index = index;
        v.nss_m1 = nss_m1;
        v.nbpsc = nbpsc;
        v.phase = phase;
        v.ramp = ramp;
        syms[key] = v;
        num_syms[pkt] = sym + 1;
      end
      for (int c = 0; c < NUM_CHAINS; c++) begin
        int re, im;
        void'($fscanf(fd, "%d %d", re, im));
        syms[key].y[sc][c][0] = re;
        syms[key].y[sc][c][1] = im;
      end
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
              "%d %d %d %d %d %d %d %d %d %f %f %f",
              e.pkt,
              e.sym,
              e.legacy,
              e.sc,
              e.step,
              e.stream,
              e.risky,
              e.well,
              e.band,
              e.re,
              e.im,
              e.sinr
          ) != 12)
        break;
      softs.push_back(e);
    end
    $fclose(fd);
    if (packets.size() == 0 || chmats.size() == 0 || softs.size() == 0) fail("empty stimulus");
    $display("%0d packets, %0d subcarriers, %0d soft symbols", packets.size(), chmats.size(),
             softs.size());
  end

  // Packet state shared by the threads below
  int current_pkt = 0;
  int current_nss = 1;
  int flush_cycle = -1;
  bit flushed = 1'b0;
  int slot_pkt[SLOTS];
  int slot_sym[SLOTS];
  int done_cycle[int];
  int strobe_cycle[int];
  int first_soft[int];
  int last_soft[int];
  int delivered_of[int];

  function automatic int sym_of(int kind, int index);
    if (kind == int'(SYM_HDR)) return index;
    return packets[current_pkt].hdr_syms + index;
  endfunction

  // Row monitor. Rows belong to the passes in the order prep took them, and a
  // pass is complete once every subcarrier it took has its N_ss rows.
  localparam int ROW_BITS = STREAM_W + (NUM_CHAINS + NUM_STREAMS) * $bits(chan_t) + SINR_W + 6;

  pass_t passes[$];
  int pass_count = 0;
  int accept_at[int];
  logic [ROW_BITS-1:0] row_words[int];
  int rows_checked = 0;
  int twin_rows = 0;
  int steps_seen = 0;
  int prep_latency_min = 1 << 30;
  int prep_latency_max = 0;
  int order_skipped = 0;
  int sinr_checked = 0;
  int band_rows = 0;
  real sinr_err_max = 0.0;
  real filter_err_max = 0.0;
  real cancel_err_max = 0.0;
  int hw_sinr_code[2][NUM_DATA_SC][NUM_STREAMS];
  int row_tag = 0;
  int row_legacy = 0;
  int row_count = 0;

  function automatic bit rows_done();
    foreach (passes[i])
    if (!passes[i].closed || passes[i].written != passes[i].sent * passes[i].nss) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    if ($bits(coef.wr_row) != ROW_BITS) fail("row width");
  end

  always @(posedge clk) begin
    if (rst_n && coef.wr_valid) begin
      int sc, step, key, legacy, nss, pkt, index, twin;
      row_t e;
      real hw_sinr, fnorm, ferr, scale;
      while (passes.size() > 0 && passes[0].closed &&
             passes[0].written == passes[0].sent * passes[0].nss)
      void'(passes.pop_front());
      if (passes.size() == 0) fail($sformatf("row at addr %0d with no pass open", coef.wr_addr));
      if (passes[0].written == passes[0].sent * passes[0].nss)
        fail($sformatf(
             "pkt %0d: row at addr %0d before its subcarrier was taken", passes[0].pkt, coef.wr_addr
             ));
      pkt = passes[0].pkt;
      legacy = passes[0].legacy;
      nss = passes[0].nss;
      index = passes[0].written;
      if (row_trace)
        $display(
            "[%0d] row addr %0d stream %0d first %0d done %0d, due: pkt %0d pass %0d row %0d",
            cycles,
            coef.wr_addr,
            coef.wr_row.stream,
            coef.wr_first,
            coef.wr_done,
            pkt,
            legacy,
            index
        );
      sc   = int'(coef.wr_addr) / nss;
      step = int'(coef.wr_addr) % nss;
      if (sc != index / nss)
        fail(
            $sformatf(
            "pkt %0d pass %0d: row of subcarrier %0d where %0d is due", pkt, legacy, sc, index / nss
            ));
      if (index % nss == 0) steps_seen = 0;
      if (steps_seen & (1 << step))
        fail($sformatf("pkt %0d sc %0d: step %0d written twice", pkt, sc, step));
      steps_seen |= 1 << step;
      if (coef.wr_first != (index == 0))
        fail($sformatf(
             "pkt %0d pass %0d: wr_first %0d on row %0d", pkt, legacy, coef.wr_first, index));
      if (coef.wr_done != (index == NUM_DATA_SC * nss - 1))
        fail($sformatf("pkt %0d pass %0d: wr_done %0d on row %0d", pkt, legacy, coef.wr_done, index
             ));
      key = row_key(pkt, legacy, sc, step);
      if (!rows.exists(key)) fail($sformatf("unexpected row pkt %0d addr %0d", pkt, coef.wr_addr));
      e = rows[key];

      // A packet sent again with gaps must give the same rows bit for bit
      row_words[key] = ROW_BITS'(coef.wr_row);
      twin = packets[pkt].twin;
      if (twin >= 0) begin
        if (row_words[key] != row_words[row_key(twin, legacy, sc, step)])
          fail($sformatf(
               "pkt %0d sc %0d step %0d: row differs from pkt %0d sent without gaps",
               pkt,
               sc,
               step,
               twin
               ));
        twin_rows++;
      end
      if (trace_fd != 0) begin
        string line;
        line = $sformatf(
            "row %0d %0d %0d %0d %0d %0d %0d",
            pkt,
            legacy,
            sc,
            step,
            coef.wr_row.stream,
            coef.wr_row.shift,
            coef.wr_row.sinr
        );
        for (int c = 0; c < NUM_CHAINS; c++) begin
          line = {
            line,
            $sformatf(" %0d %0d", int'(coef.wr_row.filter[c].re), int'(coef.wr_row.filter[c].im))
          };
        end
        for (int s = 0; s < NUM_STREAMS; s++) begin
          line = {
            line,
            $sformatf(" %0d %0d", int'(coef.wr_row.cancel[s].re), int'(coef.wr_row.cancel[s].im))
          };
        end
        $fdisplay(trace_fd, "%s", line);
      end

      hw_sinr = real'(coef.wr_row.sinr) / 16.0;
      if (!e.amb && int'(coef.wr_row.stream) != e.order)
        fail($sformatf(
             "pkt %0d sc %0d step %0d: stream %0d, model %0d",
             pkt,
             sc,
             step,
             coef.wr_row.stream,
             e.order
             ));
      if (e.amb) order_skipped++;
      hw_sinr_code[legacy][sc][coef.wr_row.stream] = int'(coef.wr_row.sinr);
      if (e.well && !e.amb && e.sinr >= 1.0) begin
        real err;
        err = absr(db(hw_sinr) - db(e.sinr < SINR_MAX ? e.sinr : SINR_MAX));
        if (err > sinr_err_max) sinr_err_max = err;
        if (err > SINR_DB_TOL)
          fail($sformatf(
               "pkt %0d sc %0d step %0d: SINR %f, model %f", pkt, sc, step, hw_sinr, e.sinr));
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
          fail($sformatf("pkt %0d sc %0d step %0d: filter error %f", pkt, sc, step, ferr));
        for (int s = 0; s < NUM_STREAMS; s++) begin
          real cerr;
          cerr = absr(real'(coef.wr_row.cancel[s].re) / CANCEL_ONE - e.c[s][0]) +
              absr(real'(coef.wr_row.cancel[s].im) / CANCEL_ONE - e.c[s][1]);
          if (absr(e.c[s][0]) >= CANCEL_MAX || absr(e.c[s][1]) >= CANCEL_MAX) cerr = 0.0;
          if (cerr > cancel_err_max) cancel_err_max = cerr;
          if (cerr > CANCEL_TOL)
            fail($sformatf("pkt %0d sc %0d step %0d: cancel %0d error %f", pkt, sc, step, s, cerr));
        end
      end
      if (e.band) begin
        band_rows++;
        if (e.sinr < 1.0 && hw_sinr > BAND_SINR_MAX)
          fail($sformatf(
               "pkt %0d sc %0d step %0d: near-singular SINR %f, model %f",
               pkt,
               sc,
               step,
               hw_sinr,
               e.sinr
               ));
      end
      if (index % nss == nss - 1) begin
        int latency;
        latency = cycles - accept_at[passes[0].id*NUM_DATA_SC+sc];
        if (latency < prep_latency_min) prep_latency_min = latency;
        if (latency > prep_latency_max) prep_latency_max = latency;
      end
      passes[0].written = index + 1;
      row_tag <= pkt % 4;
      row_legacy <= legacy;
      row_count <= index + 1;
      rows_checked++;
    end
  end

  // Tag, pass and row count follow one cycle after the write
  logic wrote = 1'b0;
  always @(posedge clk) begin
    if (wrote && int'(coef.wr_tag) != row_tag)
      fail($sformatf("row tag %0d, expected %0d", coef.wr_tag, row_tag));
    if (wrote && int'(coef.wr_legacy) != row_legacy) fail("row pass");
    if (wrote && int'(coef.rows_written) != row_count)
      fail($sformatf("rows_written %0d after row %0d of the pass", coef.rows_written, row_count));
    wrote <= rst_n && coef.wr_valid;
  end

  // Ready against the frame rule of the unit page. Prep is empty once every
  // row of the subcarriers taken is written, and ready is then high. A
  // subcarrier stays in the stores for at least STAY_MIN cycles after it was
  // taken (the shortest latency to the last row is 45 cycles), and while one
  // surely is inside, ready is high only in the first cycle of a frame and only
  // for the stream count and mode of the subcarriers inside. Between the two,
  // prep may or may not be empty, and ready is not checked.
  localparam int STAY_MIN = 24;
  int frame_origin = 0;
  int frame_nss = 1;
  bit frame_bf = 1'b0;
  int prep_take_cycle = -(1 << 20);
  int rows_pending = 0;
  int ready_checked = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      prep_take_cycle = -(1 << 20);
      rows_pending = 0;
    end else begin
      bit same;
      bit frame_start;
      same = int'(chmat.nss_m1) + 1 == frame_nss && chmat.beamformed == frame_bf;
      frame_start = (cycles - frame_origin) % (2 * frame_nss) == 0;
      if (rows_pending == 0 && !chmat.ready) fail("prep ready low while it is empty");
      if (rows_pending > 0 && cycles - prep_take_cycle < STAY_MIN) begin
        if (chmat.ready != (frame_start && same))
          fail($sformatf(
               "prep ready %0d %0d cycles after a subcarrier with %0d streams, frame start %0d, same mode %0d",
               chmat.ready,
               cycles - prep_take_cycle,
               frame_nss,
               frame_start,
               same
               ));
        ready_checked++;
      end
      if (coef.wr_valid) rows_pending--;
      if (chmat.valid && chmat.ready && !chmat.pilot) begin
        if (rows_pending == 0 || !frame_start || !same) frame_origin = cycles;
        prep_take_cycle = cycles;
        frame_nss = int'(chmat.nss_m1) + 1;
        frame_bf = chmat.beamformed;
        rows_pending += frame_nss;
      end
    end
  end

  // Channel driver. Valid stays high from one beat to the next, and across
  // passes that follow at once, so that the accept spacing is the rate.
  int prep_gap_min = 1 << 30;
  int prep_gap_max = 0;
  int last_take = -1;
  int last_take_nss = 1;
  bit last_take_bf = 1'b0;
  int idle = 0;
  int pilots_between = 0;
  int gaps_sent = 0;
  int spacing_checked = 0;

  // Valid low for this many cycles, the next beat following at the next falling edge
  task automatic hold_off(int length);
    if (length <= 0) return;
    @(negedge clk);
    chmat.valid = 1'b0;
    repeat (length - 1) @(negedge clk);
    idle += length;
  endtask

  // Valid low for as long as the caller waits, which leaves the spacing open
  task automatic release_chmat();
    @(negedge clk);
    chmat.valid = 1'b0;
    last_take = -1;
    idle = 0;
  endtask

  task automatic drive_chmat(int pkt, int legacy, int cut_sc, bit gaps);
    pass_t pass;
    pass.id = pass_count++;
    pass.pkt = pkt;
    pass.legacy = legacy;
    pass.nss = legacy ? 1 : packets[pkt].nss_m1 + 1;
    pass.sent = 0;
    pass.written = 0;
    pass.closed = 1'b0;
    passes.push_back(pass);

    // Pilot subcarriers go to the tracker only and must leave no row
    for (int p = 0; p < (pilots ? NUM_PILOT_SC : 0); p++) begin
      @(negedge clk);
      chmat.valid = 1'b1;
      chmat.pilot = 1'b1;
      chmat.legacy = 1'(legacy);
      chmat.subcarrier = SC_IDX_W'(NUM_DATA_SC + p);
      chmat.nss_m1 = STREAM_W'(NUM_STREAMS - 1);
      for (int s = 0; s < NUM_STREAMS; s++)
      for (int c = 0; c < NUM_CHAINS; c++) chmat.data[s][c] = $urandom;
      #1;
      while (!chmat.ready) begin
        @(negedge clk);
        #1;
      end
      pilots_between++;
      @(posedge clk);
    end

    foreach (chmats[i]) begin
      int expected;
      if (chmats[i].pkt != pkt || chmats[i].legacy != legacy) continue;
      if (cut_sc >= 0 && chmats[i].sc > cut_sc) break;
      if (gaps && chmats[i].sc > 0 && $urandom_range(99) < 30) begin
        hold_off($urandom_range(1, 20));
        gaps_sent++;
      end
      @(negedge clk);
      chmat.valid = 1'b1;
      chmat.pilot = 1'b0;
      chmat.legacy = 1'(legacy);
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
      accept_at[pass.id*NUM_DATA_SC+chmats[i].sc] = cycles;
      if (chmats[i].sc == 0)
        $display(
            "[%0d] pass %0d: pkt %0d tag %0d, %s, %0d streams%s, %0d cycles after the last subcarrier",
            cycles,
            pass.id,
            pkt,
            pkt % 4,
            legacy ? "legacy" : "MIMO",
            pass.nss,
            chmats[i].bf ? " beamformed" : "",
            last_take >= 0 ? cycles - last_take : -1
        );
      passes[passes.size()-1].sent++;

      // Within a pass, or into a pass of the same stream count and mode, the next
      // beat is taken at the first frame start after the source's idle cycles, so
      // with valid held it follows after exactly 2 x N_ss
      if (last_take >= 0 && pilots_between == 0 && (chmats[i].sc > 0 ||
          chmats[i].nss_m1 + 1 == last_take_nss && chmats[i].bf[0] == last_take_bf)) begin
        expected = 2 * last_take_nss * ((idle + 2 * last_take_nss) / (2 * last_take_nss));
        if (idle == 0) begin
          if (cycles - last_take < prep_gap_min) prep_gap_min = cycles - last_take;
          if (cycles - last_take > prep_gap_max) prep_gap_max = cycles - last_take;
        end
        if (cycles - last_take != expected)
          fail($sformatf(
               "prep took a subcarrier after %0d cycles, expected %0d (%0d streams before, %0d idle, %0d pilots)",
               cycles - last_take,
               expected,
               last_take_nss,
               idle,
               pilots_between
               ));
        spacing_checked++;
      end
      last_take = cycles;
      last_take_nss = chmats[i].nss_m1 + 1;
      last_take_bf = chmats[i].bf[0];
      idle = 0;
      pilots_between = 0;
      @(posedge clk);
    end
    passes[passes.size()-1].closed = 1'b1;
  endtask

  // The chest drops the rest of a pass whose tag is flushed, so the flush comes
  // in the cycle after the last subcarrier taken
  int cuts = 0;

  task automatic cut_flush(int number);
    #1;
    pkt.flush_valid = 1'b1;
    pkt.flush_tag = TAG_W'(number % 4);
    flushed = 1'b1;
    flush_cycle = cycles;
    cuts++;
    reopen_tag(number);
    fork
      begin
        @(posedge clk);
        #1;
        pkt.flush_valid = 1'b0;
      end
    join_none
  endtask

  // The FD buffer takes no burst of a flushed tag until a fine boundary names
  // the tag again, which for the tag's next packet comes long after the flush
  initial begin
    boundary.valid = 1'b0;
    boundary.tag = '0;
    boundary.data = '0;
  end

  task automatic reopen_tag(int number);
    fork
      begin
        repeat (300) @(negedge clk);
        boundary.valid = 1'b1;
        boundary.tag = TAG_W'(number % 4);
        @(negedge clk);
        boundary.valid = 1'b0;
      end
    join_none
  endtask

  // FFT stand-in: every symbol of the packet as bursts of 64 bins in
  // bit-reversed order, two chains per pipeline
  int spec_queue[$];

  function automatic int bit_reverse(int value);
    int result;
    result = 0;
    for (int b = 0; b < BIN_IDX_W; b++) if (value & (1 << b)) result |= 1 << (BIN_IDX_W - 1 - b);
    return result;
  endfunction

  for (genvar p = 0; p < PIPES; p++) begin : g_fft
    logic bin_valid;
    bin_t bin_data;
    logic [BIN_IDX_W-1:0] bin_index;
    logic bin_last;
    burst_tag_t bin_tag;

    assign spectrum[p].valid = bin_valid;
    assign spectrum[p].data = bin_data;
    assign spectrum[p].index = bin_index;
    assign spectrum[p].last = bin_last;
    assign spectrum[p].tag = bin_tag;
    assign spectrum[p].exponent = '0;
    assign spectrum[p].overflow = 1'b0;

    initial begin
      int sent;
      sent = 0;
      bin_valid = 1'b0;
      forever begin
        @(negedge clk);
        if (sent < spec_queue.size()) begin
          int key;
          symbol_t v;
          key = spec_queue[sent];
          v   = syms[key];
          // A closed packet sends no more bursts
          for (int c = 2 * p; c < 2 * p + 2 && !flushed; c++) begin
            for (int i = 0; i < FFT_SIZE; i++) begin
              int bin, sc;
              bin = bit_reverse(i);
              sc = sc_of_bin[bin];
              bin_valid = 1'b1;
              bin_index = BIN_IDX_W'(bin);
              bin_last = i == FFT_SIZE - 1;
              bin_tag = '{
                  tag: TAG_W'((key / MAX_SYMBOLS) % 4),
                  kind: sym_kind_e'(v.kind),
                  index: SYM_W'(v.index),
                  chain: CHAIN_W'(c),
                  slips: '0
              };
              if (sc >= 0) begin
                bin_data.re = BIN_W'(v.y[sc][c][0]);
                bin_data.im = BIN_W'(v.y[sc][c][1]);
              end else begin
                bin_data = $urandom;
              end
              @(negedge clk);
            end
          end
          bin_valid = 1'b0;
          sent++;
        end
      end
    end
  end

  // Chest stand-in for the contention cases: reads random bins of a training
  // slot on every cycle until the packet is done, then releases it
  int contend;
  bit chest_busy = 1'b0;
  bit chest_finish = 1'b0;
  int chest_slot;
  int chest_reads = 0;

  always @(posedge clk) begin
    if (rst_n && fd_overrun.valid) fail("FD buffer overrun");
    if (rst_n && slot_done.valid) begin
      int slot;
      sym_kind_e kind;
      slot = int'(slot_done.data[30:28]);
      kind = sym_kind_e'(slot_done.data[25:23]);
      if (kind == SYM_TRAIN) begin
        chest_slot <= slot;
        chest_busy <= 1'b1;
      end else begin
        slot_pkt[slot] = current_pkt;
        slot_sym[slot] = sym_of(int'(kind), int'(slot_done.data[22:12]));
        done_cycle[sym_key(current_pkt, slot_sym[slot])] = cycles;
      end
    end
    if (rst_n && chest_busy && (flushed || chest_rd.req_valid && chest_rd.req_ready &&
                                chest_rd.req_release))
      chest_busy <= 1'b0;
    if (rst_n && chest_rd.req_valid && chest_rd.req_ready) chest_reads++;
  end

  always @(negedge clk) begin
    chest_rd.req_valid   <= chest_busy && !flushed;
    chest_rd.req_slot    <= SLOT_W'(chest_slot);
    chest_rd.req_bin     <= BIN_IDX_W'($urandom);
    chest_rd.req_release <= chest_finish;
  end

  // Tracker stand-in: reads the four pilots of every header and data slot,
  // releases it and strobes its phase and ramp. The last data symbol waits
  // until the one before it has left the detector, so that its latency and
  // rate are measured on an idle detector.
  int track_queue[$];

  always @(posedge clk) begin
    if (rst_n && corr_valid)
      strobe_cycle[sym_key(current_pkt, sym_of(corr_kind, corr_index))] = cycles;
  end

  always @(posedge clk) begin
    if (rst_n && slot_done.valid && (slot_done.data[25:23] == SYM_HDR ||
                                     slot_done.data[25:23] == SYM_DATA))
      track_queue.push_back(int'(slot_done.data[30:28]));
  end

  initial begin
    corr_valid = 1'b0;
    track_rd.req_valid = 1'b0;
    forever begin
      int slot, sym, key;
      symbol_t v;
      @(negedge clk);
      if (track_queue.size() == 0) continue;
      slot = track_queue.pop_front();
      sym = slot_sym[slot];
      key = sym_key(slot_pkt[slot], sym);
      v = syms[key];
      repeat ($urandom_range(2, 20)) @(negedge clk);
      if (v.kind == int'(SYM_DATA) && v.index == packets[current_pkt].data_symbols - 1 &&
          packets[current_pkt].flush_after < 0) begin
        while (last_soft[sym_key(current_pkt, sym-1)] < 0) @(negedge clk);
      end
      for (int p = 0; p < NUM_PILOT_SC && !flushed; p++) begin
        track_rd.req_valid = 1'b1;
        track_rd.req_slot = SLOT_W'(slot);
        track_rd.req_bin = PILOT_BIN[p];
        track_rd.req_release = p == NUM_PILOT_SC - 1;
        #1;
        while (!track_rd.req_ready && !flushed) begin
          @(negedge clk);
          #1;
        end
        // A read still waiting at its packet's flush is withdrawn, as the tracker does
        if (!track_rd.req_ready) begin
          track_rd.req_valid = 1'b0;
          break;
        end
        @(negedge clk);
        track_rd.req_valid = 1'b0;
      end
      if (flushed) continue;
      corr_valid = 1'b1;
      corr_tag   = TAG_W'(current_pkt % 4);
      corr_kind  = sym_kind_e'(v.kind);
      corr_index = SYM_W'(v.index);
      corr_phase = PHASE_W'(v.phase);
      corr_ramp  = PHASE_W'(v.ramp);
      @(negedge clk);
      corr_valid = 1'b0;
    end
  end

  // Flush of the packet once the detector has read a given number of bins of
  // its first data symbol
  int det_reads = 0;

  always @(posedge clk) begin
    if (rst_n && det_rd.req_valid && det_rd.req_ready && syms[sym_key(
            current_pkt, slot_sym[det_rd.req_slot]
        )].kind == int'(SYM_DATA) && syms[sym_key(
            current_pkt, slot_sym[det_rd.req_slot]
        )].index == 0)
      det_reads++;
  end

  // With +flush_on_take the flush lands in a cycle in which the detector
  // would take a vector of the flushed tag
  int flush_on_take;

  task automatic drive_flush(int number, int after);
    while (det_reads < after) @(negedge clk);
    if (flush_on_take != 0) begin
      while (!(u_det.take && u_det.y_tag == TAG_W'(number % 4))) @(negedge clk);
    end
    #1;
    pkt.flush_valid = 1'b1;
    pkt.flush_tag = TAG_W'(number % 4);
    flushed = 1'b1;
    flush_cycle = cycles;
    reopen_tag(number);
    @(negedge clk);
    pkt.flush_valid = 1'b0;
  endtask

  // Detector phasor against the exact unit phasor. The bound is the one the
  // phasor is specified to, and an angle on a table step has no remainder to
  // turn, so its phasor must be the rounded table entry itself.
  localparam int PHASE_SIZE = 1 << 16;
  localparam int PHASOR_LATENCY = 6;
  localparam int TABLE_STEP = 256;
  localparam real PHASOR_TOL = 1.6;

  real phasor_cos[PHASE_SIZE];
  real phasor_sin[PHASE_SIZE];
  int phasor_cos_round[PHASE_SIZE];
  int phasor_sin_round[PHASE_SIZE];
  logic [15:0] angle_history[PHASOR_LATENCY];
  int angle_count = 0;
  int phasor_checked = 0;
  int phasor_steps_checked = 0;
  real phasor_err_max = 0.0;

  initial begin
    string dir;
    int fd;
    if (!$value$plusargs("outdir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/phasor.txt"}, "r");
    if (fd == 0) fail("cannot open phasor.txt");
    for (int a = 0; a < PHASE_SIZE; a++) begin
      if ($fscanf(
              fd,
              "%f %f %d %d",
              phasor_cos[a],
              phasor_sin[a],
              phasor_cos_round[a],
              phasor_sin_round[a]
          ) != 4) begin
        fail($sformatf("bad phasor.txt line %0d", a + 1));
      end
    end
    $fclose(fd);
  end

  always @(posedge clk) begin
    if (rst_n && angle_count >= PHASOR_LATENCY) begin
      int  a;
      real error;
      a = int'(angle_history[PHASOR_LATENCY-1]);
      error = absr(real'(u_det.u_phasor.cosine) - phasor_cos[a]);
      if (absr(real'(u_det.u_phasor.sine) - phasor_sin[a]) > error) begin
        error = absr(real'(u_det.u_phasor.sine) - phasor_sin[a]);
      end
      if (error > phasor_err_max) phasor_err_max = error;
      if (error > PHASOR_TOL) begin
        fail($sformatf(
             "phasor of angle %0d is %0d %0d, %.2f LSB from %.4f %.4f",
             a,
             u_det.u_phasor.cosine,
             u_det.u_phasor.sine,
             error,
             phasor_cos[a],
             phasor_sin[a]
             ));
      end
      if (a % TABLE_STEP == 0) begin
        if (int'(u_det.u_phasor.cosine) != phasor_cos_round[a] ||
            int'(u_det.u_phasor.sine) != phasor_sin_round[a]) begin
          fail($sformatf(
               "phasor of table angle %0d is %0d %0d, expected %0d %0d",
               a,
               u_det.u_phasor.cosine,
               u_det.u_phasor.sine,
               phasor_cos_round[a],
               phasor_sin_round[a]
               ));
        end
        phasor_steps_checked++;
      end
      phasor_checked++;
    end
    for (int i = PHASOR_LATENCY - 1; i > 0; i--) angle_history[i] = angle_history[i-1];
    angle_history[0] = u_det.u_phasor.angle;
    if (angle_count < PHASOR_LATENCY) angle_count++;
  end

  // Vector accept times for the detector's own latency
  int take_cycle[NUM_DATA_SC];

  always @(posedge clk) begin
    if (rst_n && u_det.take) take_cycle[u_det.y_subcarrier] = cycles;
  end

  // Soft-symbol monitor
  int  soft_index = 0;
  int  soft_checked = 0;
  int  soft_skipped = 0;
  int  band_checked = 0;
  int  header_checked = 0;
  real soft_err_max = 0.0;
  real soft_err_random_max = 0.0;
  real band_soft_max = 0.0;
  int  det_latency_min = 1 << 30;
  int  det_latency_max = 0;
  int  event_latency_min = 1 << 30;
  int  event_latency_max = 0;
  int  det_span_max = 0;
  int  rate_checked = 0;
  int  mean_legacy = 0;
  int  lasts_delivered = 0;

  always @(posedge clk) begin
    symbols.ready <= $urandom_range(999) >= stall_permille;
  end

  always @(posedge clk) begin
    if (rst_n && symbols.valid && symbols.ready) begin
      soft_t_exp e;
      real re, im, err;
      int nss, key;
      if (soft_index >= softs.size()) fail("more soft symbols than expected");
      e = softs[soft_index];
      e.re = clip_soft(e.re);
      e.im = clip_soft(e.im);
      nss = e.legacy ? 1 : current_nss;
      key = sym_key(e.pkt, e.sym);
      if (e.pkt != current_pkt) fail("soft symbol of the wrong packet");
      if (flushed) fail("soft symbol after the flush of its tag");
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
      if (symbols.last != (e.sc == NUM_DATA_SC - 1)) fail("soft last");
      if (int'(symbols.tag) != e.pkt % 4) fail("soft tag");
      if (symbols.modulation != (e.legacy ? MOD_BPSK : MCS_TABLE[packets[e.pkt].mcs].modulation))
        fail("soft modulation");
      if (int'(symbols.sinr) != hw_sinr_code[e.legacy][e.sc][symbols.stream])
        fail($sformatf(
             "pkt %0d sym %0d sc %0d step %0d stream %0d: SINR %0d, row %0d",
             e.pkt,
             e.sym,
             e.sc,
             e.step,
             symbols.stream,
             symbols.sinr,
             hw_sinr_code[e.legacy][e.sc][symbols.stream]
             ));
      re  = real'(symbols.data.re) / 4096.0;
      im  = real'(symbols.data.im) / 4096.0;
      err = absr(re - e.re) + absr(im - e.im);

      // Latency and rate on the last data symbol, which starts on an idle detector
      if (e.sc == 0 && e.step == 0) begin
        first_soft[key] = cycles;
        if (!e.legacy && syms[key].index == packets[e.pkt].data_symbols - 1 &&
            packets[e.pkt].flush_after < 0) begin
          int latency;
          latency = cycles - take_cycle[0];
          if (latency < det_latency_min) det_latency_min = latency;
          if (latency > det_latency_max) det_latency_max = latency;
          latency = cycles - (done_cycle[key] > strobe_cycle[key] ? done_cycle[key] :
                                                                    strobe_cycle[key]);
          if (latency < event_latency_min) event_latency_min = latency;
          if (latency > event_latency_max) event_latency_max = latency;
        end
      end
      if (e.sc == NUM_DATA_SC - 1 && e.step == nss - 1) begin
        last_soft[key] = cycles;
        mean_legacy = e.legacy;
        lasts_delivered++;
        if (!e.legacy && syms[key].index == packets[e.pkt].data_symbols - 1) begin
          if (cycles - first_soft[key] > det_span_max) det_span_max = cycles - first_soft[key];
          if (stall_permille == 0 && !contend) begin
            if (cycles - first_soft[key] != NUM_DATA_SC * nss - 1)
              fail($sformatf(
                   "symbol took %0d cycles for %0d rows",
                   cycles - first_soft[key] + 1,
                   NUM_DATA_SC * nss
                   ));
            rate_checked++;
          end
        end
      end
      delivered_of[e.pkt]++;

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
        if (e.legacy) header_checked++;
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
        if (e.legacy) header_checked++;
      end
      soft_index++;
    end
  end

  // Mean SINR per stream against the rows and the model
  int means_checked = 0;

  always @(posedge clk) begin
    if (rst_n && sinr_mean_valid) begin
      int nss;
      nss = mean_legacy ? 1 : current_nss;
      if (int'(sinr_mean_tag) != current_pkt % 4) fail("mean SINR tag");
      if (flushed && cycles > flush_cycle) fail("mean SINR after the flush of its tag");
      for (int s = 0; s < nss; s++) begin
        longint total;
        int expected;
        real model_mean;
        bit well;
        total = 0;
        model_mean = 0.0;
        well = 1'b1;
        for (int k = 0; k < NUM_DATA_SC; k++) begin
          total += hw_sinr_code[mean_legacy][k][s];
          for (int step = 0; step < nss; step++) begin
            row_t e;
            e = rows[row_key(current_pkt, mean_legacy, k, step)];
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
  int flushes = 0;

  task automatic send_param(int number);
    @(negedge clk);
    pkt.param_valid = 1'b1;
    pkt.param_tag = TAG_W'(number % 4);
    pkt.param = '0;
    pkt.param.nss_m1 = STREAM_W'(packets[number].nss_m1);
    pkt.param.mcs = 3'(packets[number].mcs);
    @(negedge clk);
    pkt.param_valid = 1'b0;
  endtask

  initial begin
    chmat.valid = 1'b0;
    pkt.param_valid = 1'b0;
    pkt.flush_valid = 1'b0;
    #1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < packets.size(); n++) begin
      int expected_soft;
      int first_index;
      bit follows;
      packet_t p;
      p = packets[n];
      follows = n > 0 && packets[n-1].next_gap >= 0;
      current_pkt = n;
      current_nss = p.nss_m1 + 1;
      flushed = 1'b0;
      det_reads = 0;
      for (int s = 0; s < num_syms[n]; s++) begin
        first_soft[sym_key(n, s)] = -1;
        last_soft[sym_key(n, s)]  = -1;
      end
      delivered_of[n] = 0;
      first_index = soft_index;
      expected_soft = soft_index + NUM_DATA_SC * (p.data_symbols * current_nss + p.hdr_syms);

      // Parameters by tag, here ahead of the header so that the header must
      // ignore them. A packet whose pass follows the previous one at once gets
      // them while that pass is sent.
      if (follows) begin
        automatic int number = n;
        fork
          send_param(number);
        join_none
      end else begin
        send_param(n);
      end

      if (contend) begin
        symbol_t v;
        v.kind = int'(SYM_TRAIN);
        v.index = 0;
        syms[sym_key(n, TRAIN_SYM)] = v;
        spec_queue.push_back(sym_key(n, TRAIN_SYM));
        chest_finish = 1'b0;
      end
      for (int s = 0; s < num_syms[n]; s++) spec_queue.push_back(sym_key(n, s));
      fork
        begin
          if (p.header) begin
            drive_chmat(n, 1, p.cut_legacy ? p.cut_sc : -1, p.twin >= 0);
            if (p.cut_sc >= 0 && p.cut_legacy) begin
              cut_flush(n);
            end else begin
              if (p.hdr_syms > 0) begin
                // MIMO rows start once the detector has taken the last header vector
                // and the first data symbol waits with its phase, so that the legacy
                // rows are still in the store when the data could start
                release_chmat();
                for (int h = 0; h < p.hdr_syms; h++) begin
                  do @(negedge clk); while (!(u_det.take && u_det.y_legacy && u_det.y_last));
                end
                if (p.data_symbols > 0)
                  while (!strobe_cycle.exists(sym_key(n, p.hdr_syms))) @(negedge clk);
                repeat ($urandom_range(0, 40)) @(negedge clk);
              end
              drive_chmat(n, 0, p.cut_legacy ? -1 : p.cut_sc, p.twin >= 0);
              if (p.cut_sc >= 0) cut_flush(n);
            end
          end else begin
            drive_chmat(n, 0, p.cut_sc, p.twin >= 0);
            if (p.cut_sc >= 0) cut_flush(n);
          end
          if (p.next_gap > 0) hold_off(p.next_gap);
          else if (p.next_gap < 0) release_chmat();
        end
        begin
          if (p.flush_after >= 0) drive_flush(n, p.flush_after);
        end
      join

      // The next pass follows at once, and whatever this packet decodes is
      // done. Soft symbols that a cut withdrew are not expected any more.
      if (p.next_gap >= 0) begin
        soft_index = expected_soft;
        continue;
      end

      if (p.flush_after >= 0) begin
        flushes++;
        while (!rows_done()) @(posedge clk);
        repeat (300) @(posedge clk);
        if (last_soft[sym_key(n, num_syms[n]-1)] >= 0) fail("flushed symbol completed");
        soft_index = expected_soft;
      end else begin
        while (!rows_done() || soft_index < expected_soft) @(posedge clk);
      end
      if (contend) begin
        chest_finish = 1'b1;
        while (chest_busy) @(posedge clk);
        chest_finish = 1'b0;
      end
      repeat (30) @(posedge clk);
      if (means_checked != lasts_delivered) fail("mean SINR outputs missing");
      if (free_count != (SLOT_W + 1)'(SLOTS)) fail("FD slots still held after the packet");
      if (track_queue.size() != 0) fail("symbols left with the tracker");
    end
    if (!rows_done()) fail("rows missing");
    if (soft_index != softs.size()) fail("soft symbols missing");
    if (sinr_checked == 0 || soft_checked == 0) fail("nothing compared");
    if (phasor_checked == 0) fail("no phasor compared");
    if (stall_permille == 0 && !contend && rate_checked == 0) fail("rate not checked");
    if (contend && chest_reads == 0) fail("no chest reads");
    foreach (packets[i])
    if (packets[i].hdr_syms > 0 && header_checked == 0) fail("no header symbol compared");
    $display(
        "rows %0d, SINR compared %0d, max SINR error %.3f dB, max filter error %.5f, max cancel error %.5f",
        rows_checked, sinr_checked, sinr_err_max, filter_err_max, cancel_err_max);
    $display("order ambiguous rows %0d, near-singular rows %0d", order_skipped, band_rows);
    $display(
        "soft compared %0d (header %0d), skipped after a marginal decision %0d, max error %.5f well, %.5f random, near-singular %0d with max |z| %.3f",
        soft_checked, header_checked, soft_skipped, soft_err_max, soft_err_random_max,
        band_checked, band_soft_max);
    $display("prep accept spacing %0d to %0d cycles, latency %0d to %0d cycles to the last row",
             prep_gap_min, prep_gap_max, prep_latency_min, prep_latency_max);
    $display(
        "passes %0d, spacings checked %0d, ready checked on %0d cycles, input gaps %0d, cut passes %0d, rows compared with their twin %0d",
        pass_count, spacing_checked, ready_checked, gaps_sent, cuts, twin_rows);
    $display(
        "detector latency from the vector %0d to %0d, from the complete slot with its phase %0d to %0d cycles",
        det_latency_min, det_latency_max, event_latency_min, event_latency_max);
    $display("rate checked on %0d symbols, longest symbol %0d cycles, flushes %0d, chest reads %0d",
             rate_checked, det_span_max + 1, flushes, chest_reads);
    $display("phasor compared on %0d cycles (%0d on a table step), max error %.3f LSB",
             phasor_checked, phasor_steps_checked, phasor_err_max);
    $display("TEST PASSED");
    $finish;
  end

  // Output trace, for comparing two versions of the design on one case
  initial begin
    string dir;
    if (!$value$plusargs("outdir=%s", dir)) dir = ".";
    trace_fd = $fopen({dir, "/trace.txt"}, "w");
  end

  always @(posedge clk) begin
    if (rst_n && trace_fd != 0 && symbols.valid && symbols.ready) begin
      $fdisplay(trace_fd, "soft %0d %0d %0d %0d %0d %0d %0d %0d", symbols.tag, symbols.stream,
                symbols.subcarrier, symbols.data.re, symbols.data.im, symbols.sinr,
                symbols.modulation, symbols.last);
    end
    if (rst_n && trace_fd != 0 && sinr_mean_valid) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        $fdisplay(trace_fd, "mean %0d %0d %0d", sinr_mean_tag, s, sinr_mean[s]);
      end
    end
  end

  // Cycle count and watchdog. The count moves on the falling edge, so every
  // monitor sampling on the rising edge sees the same value.
  always @(negedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES)
      fail($sformatf("watchdog: %0d rows, %0d soft symbols", rows_checked, soft_index));
  end

endmodule
