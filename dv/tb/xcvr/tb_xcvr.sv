// Transceiver model against codes computed by gen.py
module tb_xcvr;
  import dvr_pkg::*;
  import dvr_tb_pkg::*;

  localparam int CHAINS = 4;
  localparam time HALF_PERIOD = 8333ps;

  logic clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  logic [CHAINS-1:0] adc_valid;
  logic [CHAINS-1:0][SAMPLE_W-1:0] adc_i;
  logic [CHAINS-1:0][SAMPLE_W-1:0] adc_q;
  logic [GAIN_W-1:0] rf_gain = 7'd64;

  dvr_xcvr_model #(
      .NUM_CHAINS(CHAINS)
  ) xcvr (
      .clk      (clk),
      .adc_valid(adc_valid),
      .adc_i    (adc_i),
      .adc_q    (adc_q),
      .rf_gain  (rf_gain)
  );

  dvr_watchdog #(.DEFAULT_CYCLES(400_000)) watchdog (.clk(clk));

  typedef enum {
    CAPTURE_OFF,
    CAPTURE_WAVE,
    CAPTURE_NOISE
  } capture_e;

  capture_e capture = CAPTURE_OFF;
  bit nominal_strobes = 1;
  int errors = 0;
  int checks = 0;

  // Captured codes per chain and wave sample
  int got_i[CHAINS][];
  int got_q[CHAINS][];
  int strobes[CHAINS][];
  longint strobe_cycle[CHAINS][];

  // Noise statistics
  real noise_sum;
  real noise_power;
  longint noise_count;

  // Strobe spacing
  longint cycle = 0;
  longint last_strobe[CHAINS];
  int short_gaps[CHAINS];
  int long_gaps[CHAINS];

  function automatic void error(string what);
    errors++;
    if (errors <= 20) $display("ERROR: %s", what);
  endfunction

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) error(what);
  endfunction

  // Monitor
  always @(posedge clk) begin
    cycle++;
    if (nominal_strobes) begin
      check(adc_valid == '0 || adc_valid == '1, $sformatf("strobes %b not together", adc_valid));
    end
    for (int c = 0; c < CHAINS; c++) begin
      if (adc_valid[c]) begin
        if (last_strobe[c] > 0) begin
          longint gap;
          gap = cycle - last_strobe[c];
          if (nominal_strobes)
            check(gap == longint'(CYCLES_PER_SAMPLE), $sformatf("chain %0d strobe gap %0d", c, gap
                  ));
          else
            check(gap >= 1 && gap <= 2 * CYCLES_PER_SAMPLE - 1, $sformatf(
                  "chain %0d strobe gap %0d", c, gap));
          if (gap < longint'(CYCLES_PER_SAMPLE)) short_gaps[c]++;
          if (gap > longint'(CYCLES_PER_SAMPLE)) long_gaps[c]++;
        end
        last_strobe[c] = cycle;

        if (capture == CAPTURE_WAVE && xcvr.playing && xcvr.play_index >= 0) begin
          int index;
          index = xcvr.play_index;
          got_i[c][index] = int'($signed(adc_i[c]));
          got_q[c][index] = int'($signed(adc_q[c]));
          strobes[c][index]++;
          strobe_cycle[c][index] = cycle;
        end
        if (capture == CAPTURE_NOISE && xcvr.playing) begin
          real re;
          real im;
          re = real'($signed(adc_i[c]));
          im = real'($signed(adc_q[c]));
          noise_sum += re + im;
          noise_power += re * re + im * im;
          noise_count += 2;
        end
      end
    end
  end

  // Case list from gen.py
  string case_name[$];
  int case_gain[$];
  int case_steps[$][$];

  function automatic void read_cases(string path);
    int fd;
    int count;
    fd = $fopen(path, "r");
    if (fd == 0) test_fail({"cannot open ", path});
    if ($fscanf(fd, " cases %d", count) != 1) test_fail({"bad header in ", path});
    for (int k = 0; k < count; k++) begin
      string name;
      int gain;
      int steps;
      int pairs[$];
      if ($fscanf(fd, " case %s gain %d steps %d", name, gain, steps) != 3)
        test_fail({"bad case line in ", path});
      for (int s = 0; s < 2 * steps; s++) begin
        int value;
        if ($fscanf(fd, " %d", value) != 1) test_fail({"bad step list in ", path});
        pairs.push_back(value);
      end
      case_name.push_back(name);
      case_gain.push_back(gain);
      case_steps.push_back(pairs);
    end
    $fclose(fd);
  endfunction

  task automatic settle_gain(int gain);
    @(posedge clk);
    rf_gain = 7'(gain);
    repeat (CYCLES_PER_SAMPLE * (SETTLE_SAMPLES + 4)) @(posedge clk);
  endtask

  function automatic void clear_capture(int samples);
    for (int c = 0; c < CHAINS; c++) begin
      got_i[c] = new[samples];
      got_q[c] = new[samples];
      strobes[c] = new[samples];
      strobe_cycle[c] = new[samples];
      foreach (strobes[c][n]) strobes[c][n] = 0;
    end
  endfunction

  // Plays the wave with gain steps and compares every code with the file
  task automatic run_case(dvr_wave wave, string name, int gain, int steps[$], string codes_path);
    int fd;
    longint expected_clipped[CHAINS];
    longint expected_railed[CHAINS];
    int mismatches = 0;

    settle_gain(gain);
    xcvr.clear_statistics();
    clear_capture(wave.samples);
    foreach (short_gaps[c]) begin
      short_gaps[c] = 0;
      long_gaps[c]  = 0;
    end

    capture = CAPTURE_WAVE;
    fork
      xcvr.play(wave);
      for (int s = 0; s < steps.size(); s += 2) begin
        int sample;
        int next_gain;
        sample = steps[s];
        next_gain = steps[s+1];
        // Set the gain after the set errors_before the step has been launched, so
        // the step sample is the first one to see it
        @(posedge clk iff xcvr.playing && xcvr.play_index == sample - 1);
        rf_gain = 7'(next_gain);
      end
    join
    capture = CAPTURE_OFF;

    fd = $fopen(codes_path, "r");
    if (fd == 0) test_fail({"cannot open ", codes_path});
    if ($fscanf(
            fd,
            " clipped %d %d %d %d",
            expected_clipped[0],
            expected_clipped[1],
            expected_clipped[2],
            expected_clipped[3]
        ) != 4)
      test_fail({"bad clipped line in ", codes_path});
    if ($fscanf(
            fd,
            " railed %d %d %d %d",
            expected_railed[0],
            expected_railed[1],
            expected_railed[2],
            expected_railed[3]
        ) != 4)
      test_fail({"bad railed line in ", codes_path});
    for (int n = 0; n < wave.samples; n++) begin
      for (int c = 0; c < CHAINS; c++) begin
        int want_i;
        int want_q;
        if ($fscanf(fd, " %d %d", want_i, want_q) != 2) test_fail({"short code file ", codes_path});
        checks++;
        if (strobes[c][n] != 1) begin
          error($sformatf("%s: chain %0d sample %0d strobed %0d times", name, c, n, strobes[c][n]));
        end else if (got_i[c][n] != want_i || got_q[c][n] != want_q) begin
          mismatches++;
          error($sformatf(
                "%s: chain %0d sample %0d code %0d %0d, expected %0d %0d",
                name,
                c,
                n,
                got_i[c][n],
                got_q[c][n],
                want_i,
                want_q
                ));
        end
      end
    end
    $fclose(fd);

    for (int c = 0; c < CHAINS; c++) begin
      check(xcvr.clipped[c] == expected_clipped[c], $sformatf(
            "%s: chain %0d clipped %0d, expected %0d", name, c, xcvr.clipped[c], expected_clipped[c]
            ));
      check(xcvr.railed[c] == expected_railed[c], $sformatf(
            "%s: chain %0d railed %0d, expected %0d", name, c, xcvr.railed[c], expected_railed[c]));
    end

    check(xcvr.gain_history.size() == steps.size() / 2, $sformatf(
          "%s: %0d gain changes recorded, expected %0d",
          name,
          xcvr.gain_history.size(),
          steps.size() / 2
          ));
    for (int s = 0; s < steps.size() / 2 && s < xcvr.gain_history.size(); s++) begin
      check(
          xcvr.gain_history[s].set_index - xcvr.play_start_sample == longint'(steps[2*s]) &&
            xcvr.gain_history[s].gain == steps[2*s+1],
          $sformatf(
          "%s: gain change %0d at sample %0d to %0d, expected %0d to %0d",
          name,
          s,
          xcvr.gain_history[s].set_index - xcvr.play_start_sample,
          xcvr.gain_history[s].gain,
          steps[2*s],
          steps[2*s+1]
          ));
    end
    $display("xcvr %s: %0d samples x %0d chains, %0d code mismatches, clipped %0d %0d %0d %0d",
             name, wave.samples, CHAINS, mismatches, xcvr.clipped[0], xcvr.clipped[1],
             xcvr.clipped[2], xcvr.clipped[3]);
  endtask

  initial begin
    dvr_wave wave;
    string   dir;
    string   message;

    wave = new();
    dir = outdir();
    message = wave.read({dir, "/wave.txt"});
    if (message != "") test_fail(message);
    read_cases({dir, "/cases.txt"});
    foreach (last_strobe[c]) last_strobe[c] = 0;

    // Gain law, clipping, quantization and settling
    foreach (case_name[k])
    run_case(wave, case_name[k], case_gain[k], case_steps[k], {dir, "/codes_", case_name[k], ".txt"
             });

    // A wave from the model's case writer, at two gains with a step and clipping
    begin
      dvr_wave model_wave = new();
      message = model_wave.read({dir, "/model_wave.txt"});
      if (message != "") test_fail(message);
      case_name.delete();
      case_gain.delete();
      case_steps.delete();
      read_cases({dir, "/model_cases.txt"});
      foreach (case_name[k])
      run_case(model_wave, case_name[k], case_gain[k], case_steps[k], {
               dir, "/codes_", case_name[k], ".txt"});
    end

    // Fixed skew: each chain strobes its own cycle of the slot, codes unchanged
    @(posedge clk);
    nominal_strobes = 0;
    xcvr.skew = '{0, 1, 2, 1};
    run_case(wave, "skew", 64, '{}, {dir, "/codes_gain64.txt"});
    for (int n = 0; n < wave.samples; n++)
    for (int c = 1; c < CHAINS; c++)
    check(strobe_cycle[c][n] - strobe_cycle[0][n] == longint'(xcvr.skew[c]), $sformatf(
          "skew: chain %0d sample %0d strobed %0d cycles after chain 0",
          c,
          n,
          strobe_cycle[c][n] - strobe_cycle[0][n]
          ));

    // Jitter: every sample still strobed once per chain, gaps of 1 to 5 cycles
    xcvr.skew   = '{1, 1, 1, 1};
    xcvr.jitter = 1;
    run_case(wave, "jitter", 64, '{}, {dir, "/codes_gain64.txt"});
    for (int c = 0; c < CHAINS; c++)
    check(short_gaps[c] > 0 && long_gaps[c] > 0, $sformatf(
          "jitter: chain %0d had %0d short and %0d long gaps", c, short_gaps[c], long_gaps[c]));
    xcvr.jitter = 0;
    xcvr.skew   = '{0, 0, 0, 0};
    repeat (2 * CYCLES_PER_SAMPLE) @(posedge clk);
    foreach (last_strobe[c]) last_strobe[c] = 0;
    @(negedge clk);
    nominal_strobes = 1;

    // Noise: zero mean and the power of sigma at gain 64
    settle_gain(64);
    noise_sum = 0.0;
    noise_power = 0.0;
    noise_count = 0;
    capture = CAPTURE_NOISE;
    xcvr.play_noise(3000, 0.1);
    capture = CAPTURE_OFF;
    begin
      real mean;
      real rms;
      real expected;
      mean = noise_sum / real'(noise_count);
      rms = $sqrt(noise_power / real'(noise_count));
      expected = 0.1 * 2048.0;
      check(noise_count == 2 * CHAINS * 3000, $sformatf("noise: %0d values", noise_count));
      check(mean > -6.0 && mean < 6.0, $sformatf("noise: mean %f", mean));
      check(rms > 0.97 * expected && rms < 1.03 * expected, $sformatf(
            "noise: rms %f, expected %f", rms, expected));
      $display("xcvr noise: mean %.2f rms %.2f, expected rms %.2f", mean, rms, expected);
    end

    // Silence at full gain
    settle_gain(127);
    clear_capture(200);
    capture = CAPTURE_WAVE;
    xcvr.play_silence(200);
    capture = CAPTURE_OFF;
    for (int n = 0; n < 200; n++)
    for (int c = 0; c < CHAINS; c++)
    check(strobes[c][n] == 1 && got_i[c][n] == 0 && got_q[c][n] == 0, $sformatf(
          "silence: chain %0d sample %0d code %0d %0d", c, n, got_i[c][n], got_q[c][n]));

    $display("xcvr: %0d checks, %0d errors", checks, errors);
    if (errors != 0) test_fail($sformatf("%0d transceiver model errors", errors));
    test_pass();
  end

endmodule
