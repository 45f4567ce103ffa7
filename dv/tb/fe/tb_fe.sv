// Front-end testbench: file-driven strobes, bit-exact outputs and measured figures
module tb_fe;
  import dvr_pkg::*;

  parameter int NUM_CHAINS = 4;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam real PI = 3.14159265358979;
  localparam real TABLE_STEP_DEG = 360.0 / 1024.0;
  localparam real ROTATION_LIMIT_DEG = TABLE_STEP_DEG / 2.0 + 0.001;

  // Rounding of the held estimate plus three times its jitter from the
  // lead-in noise of the dc case (about 0.3 LSB rms)
  localparam real DC_RESIDUAL_LIMIT = 1.5;
  localparam real DC_TRACK_LIMIT = 1.5;

  // Largest residual once a fast start is done: three times the error of a
  // 64-set mean of the start and mode cases' noise (4 LSB rms) plus rounding
  localparam int DC_START_PEAK = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic cfg_enable = 1'b0;
  logic cfg_narrow = 1'b0;
  logic [NUM_CHAINS-1:0] cfg_chain_mask = '0;
  logic [NUM_CHAINS-1:0] adc_valid = '0;
  logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_i = '0;
  logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_q = '0;
  logic dc_hold = 1'b0;
  logic dc_loose = 1'b0;
  logic dc_rewind = 1'b0;
  logic dc_relearn = 1'b0;
  logic dc_raise = 1'b0;
  logic signed [FREQ_W-1:0] nco_freq = '0;
  logic nco_reset = 1'b0;
  logic nco_jump_valid = 1'b0;
  logic signed [FREQ_W-1:0] nco_jump = '0;
  logic slip_valid = 1'b0;
  logic slip_insert = 1'b0;
  logic slip_ack;
  logic [NUM_CHAINS-1:0] sat_inc;
  logic drop_inc;

  dvr_raw_if #(.NUM_CHAINS(NUM_CHAINS)) raw ();
  dvr_sample_if #(.NUM_CHAINS(NUM_CHAINS)) rot ();

  dvr_fe #(
      .NUM_CHAINS(NUM_CHAINS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_enable    (cfg_enable),
      .cfg_narrow    (cfg_narrow),
      .cfg_chain_mask(cfg_chain_mask),
      .adc_valid     (adc_valid),
      .adc_i         (adc_i),
      .adc_q         (adc_q),
      .dc_hold       (dc_hold),
      .dc_loose      (dc_loose),
      .dc_rewind     (dc_rewind),
      .dc_relearn    (dc_relearn),
      .dc_raise      (dc_raise),
      .nco_freq      (nco_freq),
      .nco_jump_valid(nco_jump_valid),
      .nco_jump      (nco_jump),
      .nco_reset     (nco_reset),
      .slip_valid    (slip_valid),
      .slip_insert   (slip_insert),
      .slip_ack      (slip_ack),
      .raw_out       (raw),
      .rot_out       (rot),
      .sat_inc       (sat_inc),
      .drop_inc      (drop_inc)
  );

  dvr_watchdog #(.DEFAULT_CYCLES(WATCHDOG_CYCLES)) u_watchdog (.clk(clk));

  typedef int chain_values_t[NUM_CHAINS][2];

  // Stimulus
  int stim_cycles;
  int stim_valid[];
  int stim_hold[];
  int stim_mask[];
  int header_mask;
  chain_values_t stim_data[];

  // Expected sets
  int raw_count;
  int raw_cycle[];
  longint raw_phase[];
  chain_values_t raw_expected[];
  chain_values_t raw_input[];
  int raw_clip_expected[];
  int rot_count;
  int rot_source[];
  chain_values_t rot_expected[];

  // Events
  string event_kind[$];
  int event_set[$];
  longint event_value[$];

  // Raw set from which the DC estimates must report settled, -1 if unchecked
  int settled_from = -1;
  int settled_errors = 0;

  // Expected counts and measurements
  int expected_sat[4];
  int expected_drop;
  int latency_limit;
  string measure_lines[$];

  // Observed
  chain_values_t raw_seen[];
  chain_values_t rot_seen[];
  longint phase_of[];
  int raw_index = 0;
  int rot_index = 0;
  int sat_seen[NUM_CHAINS];
  int clip_seen = 0;
  int drop_seen = 0;
  int raw_latency_max = 0;
  int rot_latency_max = 0;
  int raw_last_cycle = -1;
  int rot_last_cycle = -1;
  int raw_gap_min = 1 << 30;
  int raw_gap_max = 0;
  int rot_gap_min = 1 << 30;
  int rot_gap_max = 0;
  int inserts_done = 0;
  int drops_done = 0;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  function automatic string path_of(string name);
    string dir;
    if (!$value$plusargs("outdir=%s", dir)) dir = ".";
    return {dir, "/", name};
  endfunction

  function automatic int open_file(string name);
    int fd;
    fd = $fopen(path_of(name), "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path_of(name));
      $fatal(1, "missing input file");
    end
    return fd;
  endfunction

  task automatic read_values(int fd, output chain_values_t values);
    int code;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      code = $fscanf(fd, "%d %d", values[c][0], values[c][1]);
      if (code != 2) fail("short line in an input file");
    end
  endtask

  task automatic load_files();
    int fd;
    int code;
    int narrow;
    int mask;
    int chains;
    string kind;
    int at;
    longint value;
    string line;

    fd   = open_file("stim.txt");
    code = $fscanf(fd, "%d %d %d %d", narrow, mask, chains, stim_cycles);
    if (code != 4 || chains != NUM_CHAINS) fail("stim.txt was written for another build");
    cfg_narrow  = narrow[0];
    header_mask = mask;
    stim_valid  = new[stim_cycles];
    stim_hold   = new[stim_cycles];
    stim_mask   = new[stim_cycles];
    stim_data   = new[stim_cycles];
    for (int t = 0; t < stim_cycles; t++) begin
      code = $fscanf(fd, "%d %d %d", stim_valid[t], stim_hold[t], stim_mask[t]);
      if (code != 3) fail("short stim.txt");
      read_values(fd, stim_data[t]);
    end
    $fclose(fd);

    fd = open_file("raw.txt");
    code = $fscanf(fd, "%d", raw_count);
    raw_cycle = new[raw_count];
    raw_phase = new[raw_count];
    raw_expected = new[raw_count];
    raw_input = new[raw_count];
    raw_clip_expected = new[raw_count];
    raw_seen = new[raw_count];
    phase_of = new[raw_count];
    for (int k = 0; k < raw_count; k++) begin
      code = $fscanf(fd, "%d %d", raw_cycle[k], raw_phase[k]);
      read_values(fd, raw_expected[k]);
      read_values(fd, raw_input[k]);
      code = $fscanf(fd, "%d", raw_clip_expected[k]);
      if (code != 1) fail("short line in raw.txt");
    end
    $fclose(fd);

    fd = open_file("rot.txt");
    code = $fscanf(fd, "%d", rot_count);
    rot_source = new[rot_count];
    rot_expected = new[rot_count];
    rot_seen = new[rot_count];
    for (int k = 0; k < rot_count; k++) begin
      code = $fscanf(fd, "%d", rot_source[k]);
      read_values(fd, rot_expected[k]);
    end
    $fclose(fd);

    fd = open_file("events.txt");
    forever begin
      code = $fscanf(fd, "%s %d %d", kind, at, value);
      if (code != 3 || kind == "end") break;
      event_kind.push_back(kind);
      event_set.push_back(at);
      event_value.push_back(value);
    end
    $fclose(fd);

    fd = open_file("expect.txt");
    code = $fscanf(fd, "sat %d %d %d %d\n", expected_sat[0], expected_sat[1], expected_sat[2],
                   expected_sat[3]);
    code = $fscanf(fd, "drop %d\n", expected_drop);
    code = $fscanf(fd, "latency %d\n", latency_limit);
    forever begin
      code = $fgets(line, fd);
      if (code == 0 || line.substr(0, 2) == "end") break;
      measure_lines.push_back(line);
      if (line.substr(0, 7) == "settled ") void'($sscanf(line, "settled %d", settled_from));
    end
    $fclose(fd);
  endtask

  // NCO events by raw set index, slip events by source set index
  longint phase_acc = 0;
  longint freq_now = 0;
  bit reset_pending = 0;
  longint jump_pending = 0;
  int nco_next = 0;
  int slip_next = 0;
  int source_done = 0;
  bit insert_waiting = 0;
  bit repeat_next = 0;

  function automatic bit is_slip(int index);
    return event_kind[index] == "drop" || event_kind[index] == "insert";
  endfunction

  task automatic apply_nco_events(int set_index);
    while (nco_next < event_kind.size()) begin
      if (is_slip(nco_next)) begin
        nco_next++;
      end else if (event_set[nco_next] == set_index) begin
        if (event_kind[nco_next] == "freq") begin
          nco_freq <= FREQ_W'(event_value[nco_next]);
          freq_now = event_value[nco_next];
        end else if (event_kind[nco_next] == "reset") begin
          nco_reset <= 1'b1;
          reset_pending = 1;
        end else if (event_kind[nco_next] == "jump") begin
          nco_jump_valid <= 1'b1;
          nco_jump <= FREQ_W'(event_value[nco_next]);
          jump_pending = event_value[nco_next];
        end else begin
          reset_pending = 1;
        end
        nco_next++;
      end else begin
        break;
      end
    end
  endtask

  function automatic bit values_equal(chain_values_t a, chain_values_t b);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (a[c][0] != b[c][0] || a[c][1] != b[c][1]) return 0;
    end
    return 1;
  endfunction

  function automatic string difference(chain_values_t got, chain_values_t expected);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (got[c][0] != expected[c][0] || got[c][1] != expected[c][1]) begin
        return $sformatf(
            "chain %0d got %0d %0d, expected %0d %0d",
            c,
            got[c][0],
            got[c][1],
            expected[c][0],
            expected[c][1]
        );
      end
    end
    return "no difference";
  endfunction

  function automatic chain_values_t values_of(sample_t [NUM_CHAINS-1:0] data);
    chain_values_t values;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      values[c][0] = int'(data[c].re);
      values[c][1] = int'(data[c].im);
    end
    return values;
  endfunction

  // Drive and monitor
  int current = -1;
  bit running = 0;

  always @(posedge clk) begin
    if (!running) cfg_chain_mask <= NUM_CHAINS'(header_mask);
    if (running) begin
      nco_reset <= 1'b0;
      nco_jump_valid <= 1'b0;
      if (current < 0) apply_nco_events(0);

      // Counter increments
      for (int c = 0; c < NUM_CHAINS; c++) sat_seen[c] += int'(sat_inc[c]);
      drop_seen += int'(drop_inc);

      // Raw sets
      if (raw.valid) begin
        chain_values_t values;
        int latency;
        values = values_of(raw.data);
        if (raw_index >= raw_count) fail("more raw sets than expected");
        if (!values_equal(values, raw_expected[raw_index])) begin
          fail($sformatf(
               "raw set %0d differs, %s", raw_index, difference(values, raw_expected[raw_index])));
        end
        if (int'(raw.clip) != raw_clip_expected[raw_index]) begin
          fail($sformatf(
               "raw set %0d clip flag %0d, expected %0d",
               raw_index,
               raw.clip,
               raw_clip_expected[raw_index]
               ));
        end
        clip_seen += int'(raw.clip);
        if (settled_from >= 0 && raw.dc_settled != (raw_index >= settled_from)) begin
          if (settled_errors == 0) begin
            $display("raw set %0d: dc_settled %0d, expected from set %0d", raw_index,
                     raw.dc_settled, settled_from);
          end
          settled_errors++;
        end
        raw_seen[raw_index] = values;
        latency = current - raw_cycle[raw_index];
        if (latency > raw_latency_max) raw_latency_max = latency;
        if (raw_last_cycle >= 0) begin
          if (current - raw_last_cycle < raw_gap_min) raw_gap_min = current - raw_last_cycle;
          if (current - raw_last_cycle > raw_gap_max) raw_gap_max = current - raw_last_cycle;
        end
        raw_last_cycle = current;

        phase_of[raw_index] = ((reset_pending ? 0 : phase_acc) + jump_pending) &
            ((64'd1 << FREQ_W) - 1);
        reset_pending = 0;
        jump_pending = 0;
        if (phase_of[raw_index] != raw_phase[raw_index]) fail("NCO phase bookkeeping disagrees");
        phase_acc = (phase_of[raw_index] + freq_now) & ((64'd1 << FREQ_W) - 1);
        raw_index++;
        apply_nco_events(raw_index);
      end

      // Slip handshake
      if (slip_valid && slip_ack) begin
        slip_valid <= 1'b0;
        if (slip_insert) begin
          insert_waiting = 1;
          inserts_done++;
        end else begin
          source_done++;
          drops_done++;
        end
        slip_next++;
      end

      // Derotated sets
      if (rot.valid) begin
        chain_values_t values;
        int latency;
        values = values_of(rot.data);
        if (rot_index >= rot_count) fail("more derotated sets than expected");
        if (!values_equal(values, rot_expected[rot_index])) begin
          fail($sformatf(
               "derotated set %0d differs, %s",
               rot_index,
               difference(
                   values, rot_expected[rot_index]
               )
               ));
        end
        rot_seen[rot_index] = values;
        if (repeat_next) begin
          repeat_next = 0;
          if (!values_equal(values, rot_seen[rot_index-1])) fail("repeated set differs");
        end else begin
          if (rot_source[rot_index] != source_done) fail("derotated set from the wrong source");
          source_done++;
          if (insert_waiting) begin
            insert_waiting = 0;
            repeat_next = 1;
          end
          latency = current - raw_cycle[rot_source[rot_index]];
          if (latency > rot_latency_max) rot_latency_max = latency;
          if (rot_last_cycle >= 0) begin
            if (current - rot_last_cycle < rot_gap_min) rot_gap_min = current - rot_last_cycle;
            if (current - rot_last_cycle > rot_gap_max) rot_gap_max = current - rot_last_cycle;
          end
          rot_last_cycle = current;
        end
        rot_index++;
      end

      // Next slip command
      while (slip_next < event_kind.size() && !is_slip(slip_next)) slip_next++;
      if (!slip_valid || slip_ack) begin
        if (slip_next < event_kind.size() && event_set[slip_next] == source_done
            && !(slip_valid && slip_ack)) begin
          slip_valid  <= 1'b1;
          slip_insert <= event_kind[slip_next] == "insert";
        end
      end

      // Stimulus for the next cycle
      current++;
      if (current < stim_cycles) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          adc_valid[c] <= stim_valid[current][c];
          adc_i[c] <= SAMPLE_W'(stim_data[current][c][0]);
          adc_q[c] <= SAMPLE_W'(stim_data[current][c][1]);
        end
        dc_hold <= stim_hold[current][0];
        dc_rewind <= stim_hold[current][1];
        dc_relearn <= stim_hold[current][2];
        cfg_narrow <= stim_hold[current][3];
        dc_raise <= stim_hold[current][4];
        cfg_enable <= !stim_hold[current][5];
        dc_loose <= stim_hold[current][6];
        cfg_chain_mask <= NUM_CHAINS'(stim_mask[current]);
      end else begin
        adc_valid <= '0;
      end
    end
  end

  // Measurements
  function automatic real wrap_deg(real angle);
    real value = angle;
    while (value > 180.0) value -= 360.0;
    while (value <= -180.0) value += 360.0;
    return value;
  endfunction

  task automatic check_phase();
    real worst = 0.0;
    real worst_margin = 1.0e9;
    real sum_square = 0.0;
    int  used = 0;
    for (int q = 0; q < rot_count; q++) begin
      int k = rot_source[q];
      for (int c = 0; c < NUM_CHAINS; c++) begin
        real in_re = real'(raw_seen[k][c][0]);
        real in_im = real'(raw_seen[k][c][1]);
        real out_re = real'(rot_seen[q][c][0]);
        real out_im = real'(rot_seen[q][c][1]);
        real magnitude = $sqrt(in_re * in_re + in_im * in_im);
        real error_deg;
        real limit;
        if (magnitude < 256.0 || magnitude > 2000.0) continue;
        error_deg = wrap_deg(
            ($atan2(
                out_im, out_re
            ) - $atan2(
                in_im, in_re)) * 180.0 / PI + 360.0 * real'(phase_of[k]) / real'(64'd1 << FREQ_W)
        );
        limit = ROTATION_LIMIT_DEG + $asin(0.7072 / magnitude) * 180.0 / PI;
        if (error_deg < 0) error_deg = -error_deg;
        if (error_deg > worst) worst = error_deg;
        if (limit - error_deg < worst_margin) worst_margin = limit - error_deg;
        sum_square += error_deg * error_deg;
        used++;
        if (error_deg > limit) begin
          fail($sformatf(
               "phase error %.4f deg above %.4f at set %0d chain %0d", error_deg, limit, k, c));
        end
      end
    end
    if (used < 1000) fail("too few samples for the phase check");
    $display("phase: %0d samples, max error %.4f deg, rms %.4f deg, smallest margin %.4f deg",
             used, worst, $sqrt(sum_square / used), worst_margin);
  endtask

  task automatic check_dc(string line, ref int window_first, ref int window_last,
                          ref int hold_first);
    int chain;
    int rail;
    int offset;
    int theory;
    int settle;
    int code;
    int step;
    step = 0;
    code = $sscanf(line, "dc_settle %d %d %d %d %d", chain, rail, offset, theory, step);
    if (code < 4) fail("bad dc_settle line");
    settle = 0;
    for (int n = step; n < window_first; n++) begin
      int residual = raw_seen[n][chain][rail] - (raw_input[n][chain][rail] - offset);
      if (residual > 2 || residual < -2) settle = n + 1 - step;
    end
    $display("dc: chain %0d rail %0d offset %0d settles in %0d sets, IIR gives %0d", chain, rail,
             offset, settle, theory);
    if (settle > theory + theory / 10 + 8 || settle < theory - theory / 10 - 8) begin
      fail($sformatf("DC settling %0d sets, expected %0d", settle, theory));
    end
    begin
      real sum = 0.0;
      real mean;
      int  held = raw_seen[hold_first][chain][rail] - (raw_input[hold_first][chain][rail] - offset);
      for (int n = hold_first; n < window_last; n++) begin
        int residual = raw_seen[n][chain][rail] - (raw_input[n][chain][rail] - offset);
        if (residual != held) fail($sformatf("DC estimate moved during hold at set %0d", n));
        sum += real'(residual);
      end
      mean = sum / real'(window_last - hold_first);
      $display("dc: chain %0d rail %0d residual over the held packet %.3f LSB", chain, rail, mean);
      if (mean > DC_RESIDUAL_LIMIT || mean < -DC_RESIDUAL_LIMIT) begin
        fail("residual DC above the limit during the packet");
      end
    end
  endtask

  // Residual against the offset after a relearn, from the first checked set on
  task automatic check_track(string line);
    int  chain;
    int  rail;
    int  offset;
    int  first;
    int  last;
    int  settle;
    real sum_square = 0.0;
    real rms;
    if ($sscanf(line, "dc_track %d %d %d %d %d", chain, rail, offset, first, last) != 5)
      fail("bad dc_track line");
    if (last > raw_count) fail("dc_track window beyond the raw sets");
    settle = 0;
    for (int n = 0; n < last; n++) begin
      int residual = raw_seen[n][chain][rail] - (raw_input[n][chain][rail] - offset);
      if (n >= first) sum_square += real'(residual * residual);
      if (residual > 3 || residual < -3) settle = n + 1;
    end
    rms = $sqrt(sum_square / real'(last - first));
    $display(
        "dc: chain %0d rail %0d offset %0d, last residual above 3 LSB at set %0d, rms %.3f LSB from set %0d",
        chain, rail, offset, settle, rms, first);
    if (rms > DC_TRACK_LIMIT) fail($sformatf("residual DC %.3f LSB rms after the relearn", rms));
  endtask

  // Residual against the offset once a fast start is done, or after a mode
  // change that must keep the estimates
  task automatic check_start(string line);
    int  chain;
    int  rail;
    int  offset;
    int  first;
    int  last;
    int  peak;
    real sum_square = 0.0;
    real rms;
    if ($sscanf(line, "dc_start %d %d %d %d %d", chain, rail, offset, first, last) != 5)
      fail("bad dc_start line");
    if (last > raw_count || first >= last) fail("dc_start window outside the raw sets");
    peak = 0;
    for (int n = first; n < last; n++) begin
      int residual = raw_seen[n][chain][rail] - (raw_input[n][chain][rail] - offset);
      sum_square += real'(residual * residual);
      if (residual > peak) peak = residual;
      if (-residual > peak) peak = -residual;
    end
    rms = $sqrt(sum_square / real'(last - first));
    $display(
        "dc: chain %0d rail %0d offset %0d, residual from set %0d rms %.3f LSB, largest %0d LSB",
        chain, rail, offset, first, rms, peak);
    if (rms > DC_TRACK_LIMIT) fail($sformatf("residual DC %.3f LSB rms from set %0d", rms, first));
    if (peak > DC_START_PEAK) fail($sformatf("residual DC of %0d LSB from set %0d", peak, first));
  endtask

  real pass_min = 1.0e9;
  real pass_max = -1.0e9;
  real stop_worst = 1.0e9;

  task automatic check_tone(string line);
    string kind;
    int first;
    int last;
    real freq;
    real amplitude;
    real expected;
    int code;
    code = $sscanf(line, "tone %s %d %d %f %f %f", kind, first, last, freq, amplitude, expected);
    if (code != 6) fail("bad tone line");
    for (int c = 0; c < NUM_CHAINS; c++) begin
      real sum_re = 0.0;
      real sum_im = 0.0;
      real gain;
      for (int m = first; m < last; m++) begin
        real angle = -2.0 * PI * freq * real'(m);
        real x_re = real'(raw_seen[m][c][0]);
        real x_im = real'(raw_seen[m][c][1]);
        sum_re += x_re * $cos(angle) - x_im * $sin(angle);
        sum_im += x_re * $sin(angle) + x_im * $cos(angle);
      end
      gain = 20.0 * $log10(
          $sqrt(sum_re * sum_re + sum_im * sum_im) / real'(last - first) / amplitude + 1.0e-9);
      if (kind == "pass") begin
        if (gain < pass_min) pass_min = gain;
        if (gain > pass_max) pass_max = gain;
        if (gain - expected > 0.01 || expected - gain > 0.01) begin
          fail($sformatf("passband gain %.4f dB at %.4f fs, filter gives %.4f", gain, freq, expected
               ));
        end
      end else begin
        if (-gain < stop_worst) stop_worst = -gain;
        if (gain > -60.0) fail($sformatf("stopband rejection %.2f dB at %.4f fs", -gain, freq));
      end
      if (c == 0) begin
        $display("decim: %s tone at %.4f fs out, gain %.4f dB, filter %.4f dB", kind, freq, gain,
                 expected);
      end
    end
  endtask

  task automatic check_results();
    int window_first = 0;
    int window_last = 0;
    int hold_first = 0;
    bit check_rate = 0;
    if (raw_index != raw_count) fail($sformatf("%0d raw sets, expected %0d", raw_index, raw_count));
    if (rot_index != rot_count)
      fail($sformatf("%0d derotated sets, expected %0d", rot_index, rot_count));
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (sat_seen[c] != expected_sat[c]) begin
        fail($sformatf(
             "chain %0d saturation count %0d, expected %0d", c, sat_seen[c], expected_sat[c]));
      end
    end
    if (drop_seen != expected_drop)
      fail($sformatf("dropped count %0d, expected %0d", drop_seen, expected_drop));
    $display("counts: %0d raw, %0d derotated, %0d dropped, %0d drops and %0d inserts executed",
             raw_index, rot_index, drop_seen, drops_done, inserts_done);
    $display("saturation: %p, %0d raw sets flagged", sat_seen, clip_seen);
    $display("latency: raw at most %0d cycles, derotated at most %0d cycles", raw_latency_max,
             rot_latency_max);
    $display("spacing: raw %0d to %0d cycles, derotated %0d to %0d cycles", raw_gap_min,
             raw_gap_max, rot_gap_min, rot_gap_max);
    if (rot_latency_max > latency_limit) fail("latency above the limit");
    if (rot_count != raw_count - drops_done + inserts_done) fail("slips do not add up");
    if (settled_from >= 0) begin
      $display("settled: %0d raw sets against the rule from set %0d", settled_errors, settled_from);
      if (settled_errors != 0) fail("dc_settled differs from the fast-start rule");
    end

    foreach (measure_lines[i]) begin
      string line = measure_lines[i];
      if (line.substr(0, 9) == "dc_window ") begin
        // a third value starts the held part later, after a rewind
        if ($sscanf(line, "dc_window %d %d %d", window_first, window_last, hold_first) != 3)
          hold_first = window_first;
      end
    end
    foreach (measure_lines[i]) begin
      string line = measure_lines[i];
      if (line.substr(0, 9) == "dc_settle ") check_dc(line, window_first, window_last, hold_first);
      if (line.substr(0, 8) == "dc_track ") check_track(line);
      if (line.substr(0, 8) == "dc_start ") check_start(line);
      if (line.substr(0, 4) == "tone ") check_tone(line);
      if (line.substr(0, 10) == "phase_check") check_phase();
      if (line.substr(0, 9) == "check_rate") check_rate = 1;
      if (line.substr(0, 6) == "filter ") begin
        real ripple;
        real rejection;
        void'($sscanf(line, "filter %f %f", ripple, rejection));
        $display("decim: measured ripple %.4f dB, rejection %.2f dB; filter %.4f dB, %.2f dB",
                 pass_max - pass_min, stop_worst, ripple, rejection);
        if (pass_max - pass_min > ripple + 0.01) fail("passband ripple above the filter's");
      end
    end
    if (check_rate) begin
      int spacing = cfg_narrow ? 2 * CYCLES_PER_SAMPLE : CYCLES_PER_SAMPLE;
      if (raw_gap_min != spacing || raw_gap_max != spacing || rot_gap_min != spacing
          || rot_gap_max != spacing) begin
        fail("output spacing differs from the input rate");
      end
    end
  endtask

  initial begin
    load_files();
    cfg_enable = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    running = 1;
    wait (current >= stim_cycles + 80);
    @(posedge clk);
    check_results();
    $display("TEST PASSED");
    $finish;
  end

endmodule
