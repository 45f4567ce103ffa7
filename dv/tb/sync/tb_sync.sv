// Acquisition bench: detector and sync on model waveforms through the library transceiver
module tb_sync;
  import dvr_pkg::*;
  import dvr_tb_pkg::*;

  parameter int NUM_CHAINS = 4;

  localparam time HALF_PERIOD = 8333ps;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int FULL_SCALE = 2048;
  localparam real PI = 3.14159265358979;

  // Fine boundary against the true start of T1, and against the NumPy rule
  localparam int FINE_EARLY = 6;
  localparam int FINE_LATE = 0;
  localparam int RULE_TOLERANCE = 1;
  localparam int CORR_WINDOW = 32;
  // A window of 0 times out at the first set the acquisition takes, a few sets
  // after the detection
  localparam int TIMEOUT_LATE = 8;


  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  cfg_t cfg;
  logic air_done = 1'b0;
  logic [GAIN_W-1:0] rf_gain;
  logic det_valid;
  logic [31:0] det_index;
  logic det_preempt;
  logic [GAIN_W-1:0] det_gain;
  logic [MAX_CHAINS-1:0][7:0] det_rssi;
  logic coarse_valid;
  logic [31:0] coarse_index;
  logic signed [31:0] coarse_corr_re;
  logic signed [31:0] coarse_corr_im;
  logic signed [31:0] early_corr_re;
  logic signed [31:0] early_corr_im;
  logic signed [FREQ_W-1:0] nco_fine;
  logic signed [FREQ_W-1:0] nco_jump;
  logic lost_det;
  logic long_plateau;
  logic signal_loss;
  logic signed [FREQ_W-1:0] nco_freq;
  logic nco_update;
  logic fine_valid;
  logic boundary_valid;
  logic [31:0] boundary_index;
  logic acq_timeout;

  logic [NUM_CHAINS-1:0] adc_valid;
  logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_i;
  logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_q;

  dvr_raw_if #(.NUM_CHAINS(NUM_CHAINS)) raw ();
  dvr_sample_if #(.NUM_CHAINS(NUM_CHAINS)) rot ();

  dvr_xcvr_model #(
      .NUM_CHAINS(NUM_CHAINS)
  ) xcvr (
      .clk      (clk),
      .adc_valid(adc_valid),
      .adc_i    (adc_i),
      .adc_q    (adc_q),
      .rf_gain  (rf_gain)
  );

  // The transceiver strobes all chains together
  assign raw.valid = adc_valid[0];

  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain
    assign raw.data[c].re = adc_i[c];
    assign raw.data[c].im = adc_q[c];
  end

  // Clip flag of the captured codes, as the front end gives it. The bench
  // has no DC removal, so the front end's estimates count as settled.
  always_comb begin
    raw.clip = 1'b0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (cfg.chain_mask[c] && full_scale(adc_i[c], adc_q[c])) raw.clip = 1'b1;
    end
  end

  assign raw.dc_settled = 1'b1;

  dvr_agc_det #(
      .NUM_CHAINS(NUM_CHAINS)
  ) detector (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .raw_in        (raw),
      .room          (1'b1),
      .acq_timeout   (acq_timeout),
      .air_done      (air_done),
      .boundary_valid(boundary_valid),
      .dc_restart    (1'b0),
      .rf_gain       (rf_gain),
      .det_valid     (det_valid),
      .det_index     (det_index),
      .det_preempt   (det_preempt),
      .det_gain      (det_gain),
      .det_rssi      (det_rssi),
      .coarse_valid  (coarse_valid),
      .coarse_index  (coarse_index),
      .coarse_corr_re(coarse_corr_re),
      .coarse_corr_im(coarse_corr_im),
      .early_corr_re (early_corr_re),
      .early_corr_im (early_corr_im),
      .lost_det      (lost_det),
      .long_plateau  (long_plateau),
      .signal_loss   (signal_loss)
  );

  dvr_sync #(
      .NUM_CHAINS(NUM_CHAINS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .rot_in        (rot),
      .det_valid     (det_valid),
      .det_index     (det_index),
      .early_corr_re (early_corr_re),
      .early_corr_im (early_corr_im),
      .coarse_valid  (coarse_valid),
      .coarse_index  (coarse_index),
      .coarse_corr_re(coarse_corr_re),
      .coarse_corr_im(coarse_corr_im),
      .acq_abort     (1'b0),
      .nco_freq      (nco_freq),
      .nco_update    (nco_update),
      .fine_valid    (fine_valid),
      .nco_fine      (nco_fine),
      .nco_jump      (nco_jump),
      .boundary_valid(boundary_valid),
      .boundary_index(boundary_index),
      .acq_timeout   (acq_timeout)
  );

  dvr_watchdog #(.DEFAULT_CYCLES(WATCHDOG_CYCLES)) watchdog (.clk(clk));

  // Expected values
  int chains;
  int narrow;
  int timeout;
  int rule_check;
  int timeout_after;
  int cfo;
  int coarse_tolerance;
  int fine_tolerance;
  int num_packets;
  int packet_start[$];
  int packet_end[$];
  int packet_t1[$];
  int packet_rule[$];
  int packet_model[$];
  int packet_cfo[$];
  int stray_start[$];
  int stray_end[$];
  bit optional[int];
  int alternate[int][$];
  dvr_wave wave = new();

  task automatic load();
    int fd;
    string error;
    fd = $fopen({outdir(), "/expect.txt"}, "r");
    if (fd == 0) test_fail("expect.txt missing");
    void'($fscanf(fd, "chains %d\n", chains));
    void'($fscanf(fd, "narrow %d\n", narrow));
    void'($fscanf(fd, "timeout %d\n", timeout));
    void'($fscanf(fd, "checks %d %d\n", rule_check, timeout_after));
    void'($fscanf(fd, "cfo %d\n", cfo));
    void'($fscanf(fd, "tolerance %d %d\n", coarse_tolerance, fine_tolerance));
    void'($fscanf(fd, "packets %d\n", num_packets));
    for (int p = 0; p < num_packets; p++) begin
      int start, stop, t1, rule, model, applied;
      void'($fscanf(fd, "packet %d %d %d %d %d %d\n", start, stop, t1, rule, model, applied));
      packet_model.push_back(model);
      packet_cfo.push_back(applied);
      packet_start.push_back(start);
      packet_end.push_back(stop);
      packet_t1.push_back(t1);
      packet_rule.push_back(rule);
    end

    // Stray bursts, whose detections must time out, and packets the model loses too
    forever begin
      int first, last;
      if ($fscanf(fd, "stray %d %d\n", first, last) == 2) begin
        stray_start.push_back(first);
        stray_end.push_back(last);
      end else if ($fscanf(fd, "optional %d\n", first) == 1) begin
        optional[first] = 1'b1;
      end else if ($fscanf(fd, "alternate %d %d\n", first, last) == 2) begin
        alternate[first].push_back(last);
      end else begin
        break;
      end
    end
    $fclose(fd);

    error = wave.read({outdir(), "/wave.txt"});
    if (error != "") test_fail(error);
    if (chains != NUM_CHAINS || wave.chains != NUM_CHAINS)
      test_fail($sformatf("stimulus has %0d chains, build %0d", wave.chains, NUM_CHAINS));
  endtask

  function automatic longint round_real(real value);
    return (value >= 0.0) ? longint'($floor(value + 0.5)) : -longint'($floor(-value + 0.5));
  endfunction

  function automatic int clip_code(longint code);
    if (code > FULL_SCALE - 1) return FULL_SCALE - 1;
    if (code < -FULL_SCALE) return -FULL_SCALE;
    return int'(code);
  endfunction

  // Wave sample of every set the units count: both number the sets from
  // reset, and the wave starts some sets later
  int sets_seen = 0;
  int wave_first = -1;
  int sent = 0;

  function automatic int wave_sample(int index);
    return index - wave_first;
  endfunction

  // Observed events, in wave samples
  int det_at[$];
  int boundaries[$];
  int boundary_det[$];
  int timeouts[$];
  int timeout_at[int];
  int rot_sets = 0;
  int cfo_now = 0;
  int coarse_freq[int];
  int fine_freq[int];
  int done_due = -1;

  // The correlation window runs on past the short training, and so can a plateau
  function automatic int packet_of(int sample);
    for (int p = 0; p < num_packets; p++) begin
      if (sample >= packet_start[p] && sample < packet_start[p] + STF_LEN + CORR_WINDOW) return p;
    end
    return -1;
  endfunction

  function automatic int packet_around(int sample);
    for (int p = 0; p < num_packets; p++) begin
      if (sample >= packet_start[p] && sample < packet_end[p]) return p;
    end
    return -1;
  endfunction

  bit det_pulse = 1'b0;
  logic signed [FREQ_W-1:0] nco_before = '0;

  always @(posedge clk) begin
    det_pulse  <= det_valid;
    nco_before <= nco_freq;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (det_valid) begin
        int p;
        det_at.push_back(wave_sample(int'(det_index)));
        $display("detection at %0d", wave_sample(int'(det_index)));
        p = packet_of(det_at[$]);
        cfo_now = (p >= 0) ? packet_cfo[p] : cfo;
      end
      // A new packet starts from NCO 0, never from the previous packet's frequency
      if (det_pulse && nco_freq != '0) begin
        error($sformatf("NCO frequency %0d after the detection at %0d", nco_freq, det_at[$]));
      end
      // The early estimate from the detection's correlation is in force when the coarse one
      // replaces it, and it lies within twice the coarse tolerance of the applied offset
      if (nco_update && !fine_valid && rule_check != 0 &&
          distance(int'(nco_before), cfo_now) > 2 * coarse_tolerance) begin
        error($sformatf("early NCO frequency %0d, applied %0d", nco_before, cfo_now));
      end
      if (coarse_valid) begin
        $display("coarse boundary at %0d", wave_sample(int'(coarse_index)));
      end
      if (nco_update && !fine_valid) begin
        coarse_freq[det_at.size()-1] = int'(nco_freq);
        $display("coarse frequency %0d (applied %0d) at set %0d", nco_freq, cfo_now, sent);
      end
      if (fine_valid) begin
        fine_freq[det_at.size()-1] = int'(nco_freq);
        $display("fine frequency %0d (applied %0d)", nco_freq, cfo_now);
      end
      if (boundary_valid) begin
        int p;
        int at;
        at = wave_sample(int'(boundary_index));
        boundaries.push_back(at);
        boundary_det.push_back(det_at.size() - 1);
        p = packet_around(at);
        if (p >= 0) done_due = packet_end[p];
        $display("boundary at %0d", at);
      end
      if (acq_timeout) begin
        timeouts.push_back(det_at.size() - 1);
        timeout_at[det_at.size()-1] = rot_sets - 1 - wave_first;
        $display("acquisition timeout at set %0d", rot_sets - 1 - wave_first);
      end
    end
  end

  // Derotated sets so far. The unit's index of a set is its count in this order.
  always @(posedge clk) begin
    if (rst_n && rot.valid) rot_sets++;
  end

  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && dut.decide) begin
      $display("search end: span energy %0d bound %0d window start %0d", dut.span_best, dut.bound,
               dut.best_start);
    end
  end

  // Front-end stand-in, timed as in the receiver. The NCO takes nco_freq and the
  // phase jump through the receiver's register, a detection clears its phase, and
  // every derotated set leaves ROT_LAG cycles after its raw set. The table and the
  // rounding are those of the front end.
  localparam int ROT_LAG = 7;
  localparam int TABLE_W = 10;
  localparam real TRIG_SCALE = 32767.0;
  localparam int TRIG_SHIFT = 15;
  localparam longint TRIG_HALF = 64'd1 << (TRIG_SHIFT - 1);
  localparam longint PHASE_MASK = (64'd1 << FREQ_W) - 1;

  longint nco_phase = 0;
  logic signed [FREQ_W-1:0] fe_freq = '0;
  logic signed [FREQ_W-1:0] fe_jump = '0;
  bit fe_jump_valid = 1'b0;
  bit rot_pipe_valid[ROT_LAG];
  logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] rot_pipe_re[ROT_LAG];
  logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] rot_pipe_im[ROT_LAG];
  bit done_now = 1'b0;

  initial foreach (rot_pipe_valid[k]) rot_pipe_valid[k] = 1'b0;

  always @(posedge clk) begin
    longint phase_now;
    longint step;
    for (int k = ROT_LAG - 1; k > 0; k--) begin
      rot_pipe_valid[k] = rot_pipe_valid[k-1];
      rot_pipe_re[k] = rot_pipe_re[k-1];
      rot_pipe_im[k] = rot_pipe_im[k-1];
    end
    rot_pipe_valid[0] = 1'b0;
    phase_now = (rst_n && det_valid) ? 0 : nco_phase;
    step = 0;

    if (rst_n && raw.valid) begin
      longint table_index;
      real angle;
      longint cosine;
      longint sine;
      if (wave_first < 0 && xcvr.playing && xcvr.play_index == 0) wave_first = sets_seen;
      sets_seen++;
      if (wave_first >= 0) sent = sets_seen - wave_first;

      table_index = ((phase_now + (64'd1 << (FREQ_W - TABLE_W - 1))) >> (FREQ_W - TABLE_W)) &
          ((64'd1 << TABLE_W) - 1);
      angle = 2.0 * PI * real'(table_index) / real'(1 << TABLE_W);
      cosine = round_real(TRIG_SCALE * $cos(angle));
      sine = round_real(TRIG_SCALE * $sin(angle));
      for (int c = 0; c < NUM_CHAINS; c++) begin
        longint in_re;
        longint in_im;
        in_re = longint'($signed(raw.data[c].re));
        in_im = longint'($signed(raw.data[c].im));
        rot_pipe_re[0][c] =
            SAMPLE_W'(clip_code((in_re * cosine + in_im * sine + TRIG_HALF) >>> TRIG_SHIFT));
        rot_pipe_im[0][c] =
            SAMPLE_W'(clip_code((in_im * cosine - in_re * sine + TRIG_HALF) >>> TRIG_SHIFT));
      end
      rot_pipe_valid[0] = 1'b1;
      step = longint'(fe_freq);

      if (wave_first >= 0 && sent - 1 == done_due) begin
        done_now = 1'b1;
        done_due = -1;
      end
    end

    if (fe_jump_valid) step += longint'(fe_jump);
    nco_phase = (phase_now + step) & PHASE_MASK;

    // Receiver register, seen from the next cycle on
    fe_freq = nco_freq;
    fe_jump_valid = rst_n && fine_valid;
    if (fine_valid) fe_jump = nco_jump;
  end

  always @(negedge clk) begin
    rot.valid = rot_pipe_valid[ROT_LAG-1];
    if (rot_pipe_valid[ROT_LAG-1]) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        rot.data[c].re = rot_pipe_re[ROT_LAG-1][c];
        rot.data[c].im = rot_pipe_im[ROT_LAG-1][c];
      end
    end
    air_done = done_now;
    done_now = 1'b0;
  end

  function automatic int distance(int a, int b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic bit in_stray(int sample);
    foreach (stray_start[i]) begin
      if (sample >= stray_start[i] && sample < stray_end[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  int errors = 0;

  function automatic void error(string message);
    errors++;
    $display("ERROR: %s", message);
  endfunction

  task automatic check();
    int decoded = 0;
    int packet_det  [int];

    // Every timeout comes at the set ACQ.WINDOW x 16 after its detection, and a
    // window of 0 times out at once
    foreach (timeout_at[d]) begin
      if (timeout == 0 ? timeout_at[d] <= det_at[d] || timeout_at[d] > det_at[d] + TIMEOUT_LATE :
          timeout_at[d] != det_at[d] + timeout)
        error($sformatf("detection at %0d timed out at %0d, window %0d", det_at[d], timeout_at[d],
                        timeout));
    end

    // Every detection belongs to a packet's short training or to a stray burst
    foreach (det_at[d]) begin
      int p;
      p = packet_of(det_at[d]);
      if (p >= 0) begin
        if (packet_det.exists(p)) error($sformatf("packet %0d detected twice", p));
        packet_det[p] = d;
      end else if (in_stray(det_at[d])) begin
        if (!(d inside {timeouts}))
          error($sformatf("stray detection at %0d did not time out", det_at[d]));
        if (d inside {boundary_det})
          error($sformatf("stray detection at %0d has a boundary", det_at[d]));
      end else begin
        error($sformatf("detection %0d outside every packet", det_at[d]));
      end
    end

    for (int p = 0; p < num_packets; p++) begin
      int hits = 0;
      int found = 0;
      int d;
      bit timed_out;
      if (!packet_det.exists(p)) begin
        if (!optional.exists(p)) error($sformatf("packet %0d not detected", p));
        $display("packet %0d: not detected, lost by the model as well", p);
        continue;
      end
      d = packet_det[p];
      timed_out = d inside {timeouts};
      foreach (boundaries[i]) begin
        if (packet_around(boundaries[i]) == p) begin
          hits++;
          found = boundaries[i];
        end
      end
      $display("packet %0d: detection %0d sets into the short training, %0d boundaries%s", p,
               det_at[d] - packet_start[p], hits, timed_out ? ", timed out" : "");

      if (optional.exists(p) && timed_out && hits == 0) begin
        $display("packet %0d: timed out, lost by the model as well", p);
        continue;
      end

      // A late detection may close on the acquisition timeout instead of decoding
      if (packet_rule[p] >= 0 && timed_out && det_at[d] - packet_start[p] <= timeout_after)
        error($sformatf(
              "packet %0d detected %0d sets into the short training timed out",
              p,
              det_at[d] - packet_start[p]
              ));
      if (packet_rule[p] < 0 || (timed_out && hits == 0)) begin
        if (!timed_out) error($sformatf("packet %0d without long training did not time out", p));
        if (hits != 0) error($sformatf("packet %0d has a boundary", p));
        continue;
      end

      begin
        int offset;
        int errors_before;
        errors_before = errors;
        if (timed_out || hits != 1 || !coarse_freq.exists(d) || !fine_freq.exists(d)) begin
          error($sformatf("packet %0d: %0d boundaries%s", p, hits, timed_out ? ", timed out" : ""));
          continue;
        end
        offset = found - packet_t1[p];
        $display(
            "packet %0d: boundary error %0d, rule %0d, coarse error %0d, fine error %0d, reference %0d",
            p, offset, found - packet_rule[p], coarse_freq[d] - packet_cfo[p],
            fine_freq[d] - packet_cfo[p], packet_model[p] - packet_cfo[p]);
        if (offset < -FINE_EARLY || offset > FINE_LATE)
          error($sformatf("packet %0d boundary off by %0d", p, offset));
        // At 3 dB the rule itself wanders between paths, so only the window is checked
        // there. A candidate of a tie in the model's path tests counts as the rule.
        if (rule_check != 0 && distance(found, packet_rule[p]) > RULE_TOLERANCE) begin
          bit near_tie = 1'b0;
          if (alternate.exists(p)) begin
            foreach (alternate[p][i]) begin
              if (distance(found, alternate[p][i]) <= RULE_TOLERANCE) near_tie = 1'b1;
            end
          end
          if (!near_tie)
            error($sformatf("packet %0d boundary %0d, NumPy rule %0d", p, found, packet_rule[p]));
        end
        if (distance(coarse_freq[d], packet_cfo[p]) > coarse_tolerance) begin
          error($sformatf("packet %0d coarse CFO %0d, applied %0d", p, coarse_freq[d], packet_cfo[p]));
        end
        if (distance(fine_freq[d], packet_model[p]) > fine_tolerance) begin
          error($sformatf("packet %0d fine CFO %0d, reference %0d", p, fine_freq[d], packet_model[p]
                ));
        end
        if (errors == errors_before) decoded++;
      end
    end
    $display("%0d of %0d packets acquired", decoded, num_packets);
    if (errors != 0) test_fail($sformatf("%0d errors", errors));
  endtask

  initial begin
    load();
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.narrow = narrow[0];
    cfg.chain_mask = MAX_CHAINS'((1 << NUM_CHAINS) - 1);
    cfg.det_threshold = 8'h80;
    cfg.det_plateau = 8'h20;
    cfg.agc_target = 8'h14;
    cfg.agc_search_gain = 7'h40;
    cfg.sat_step = 8'h14;
    cfg.acq_window = 8'(timeout / 16);
    cfg.fine_fraction = 4'h8;
    cfg.preempt_margin = 8'h06;
    cfg.loss_threshold = 8'h0A;
    cfg.loss_time = 8'h0A;
    rot.valid = 1'b0;
    rot.data = '0;
    if (narrow != 0) xcvr.set_cycles = 2 * CYCLES_PER_SAMPLE;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    xcvr.play(wave);
    xcvr.play_silence(ROT_LAG + 2);
    repeat (100) @(negedge clk);
    check();
    test_pass();
  end

endmodule
