// FFT testbench: bursts from gen.py, bins against double-precision expectations
module tb_fft;
  import dvr_pkg::*;

  parameter int PIPES = 1;

  localparam int MAX_BURSTS = 256;
  localparam real RMS_LIMIT = 2.0;
  localparam real BIN_LIMIT = 4.0;
  localparam real RAIL_HIGH = 32767.5;
  localparam real RAIL_LOW = -32768.5;
  localparam int WATCHDOG = 200000;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Stimulus and expectations
  int num_bursts;
  int burst_pipe[MAX_BURSTS];
  int burst_exponent[MAX_BURSTS];
  int burst_tag[MAX_BURSTS];
  int sample_re[MAX_BURSTS][FFT_SIZE];
  int sample_im[MAX_BURSTS][FFT_SIZE];
  int sample_wait[MAX_BURSTS][FFT_SIZE];
  real expect_re[MAX_BURSTS][FFT_SIZE];
  real expect_im[MAX_BURSTS][FFT_SIZE];
  bit loaded = 0;

  int stall_percent = 0;
  int max_latency = 100;
  bit check_rate = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endtask

  initial begin
    string outdir;
    int fd;
    int count;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("max_latency=%d", max_latency));
    check_rate = $test$plusargs("check_rate");

    fd = $fopen({outdir, "/stim.txt"}, "r");
    if (fd == 0) fail("no stim.txt");
    count = $fscanf(fd, "%d", num_bursts);
    if (count != 1 || num_bursts < 1 || num_bursts > MAX_BURSTS) fail("bad burst count");
    for (int b = 0; b < num_bursts; b++) begin
      count = $fscanf(fd, "%d %d %d", burst_pipe[b], burst_exponent[b], burst_tag[b]);
      if (count != 3 || burst_pipe[b] >= PIPES) fail($sformatf("bad header of burst %0d", b));
      for (int n = 0; n < FFT_SIZE; n++) begin
        count = $fscanf(fd, "%d %d %d", sample_re[b][n], sample_im[b][n], sample_wait[b][n]);
        if (count != 3) fail($sformatf("bad sample %0d of burst %0d", n, b));
      end
    end
    $fclose(fd);

    fd = $fopen({outdir, "/expect.txt"}, "r");
    if (fd == 0) fail("no expect.txt");
    for (int b = 0; b < num_bursts; b++) begin
      for (int k = 0; k < FFT_SIZE; k++) begin
        count = $fscanf(fd, "%f %f", expect_re[b][k], expect_im[b][k]);
        if (count != 2) fail($sformatf("bad expectation %0d of burst %0d", k, b));
      end
    end
    $fclose(fd);
    loaded = 1;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Results
  longint in_last_cycle[MAX_BURSTS];
  longint out_last_cycle[MAX_BURSTS];
  bit burst_done[MAX_BURSTS];
  int bins_checked = 0;
  int bins_saturated = 0;
  int bursts_scored = 0;
  real worst_rms = 0.0;
  real worst_bin = 0.0;
  real total_square = 0.0;
  longint worst_latency = 0;
  longint in_waits = 0;
  longint out_holes = 0;

  // One component against its double-precision value. Near a rail the bin may
  // saturate or not, because the design's own error can push it either way.
  typedef struct {
    bit  must_rail;
    bit  may_rail;
    bit  railed;
    bit  bad;
    real error;
  } verdict_t;

  function automatic verdict_t judge(input real value, input int bin);
    verdict_t verdict;
    int rail;
    rail = value > 0 ? 32767 : -32768;
    verdict.must_rail = value > RAIL_HIGH + BIN_LIMIT || value < RAIL_LOW - BIN_LIMIT;
    verdict.may_rail = value > RAIL_HIGH - BIN_LIMIT || value < RAIL_LOW + BIN_LIMIT;
    verdict.railed = verdict.may_rail && bin == rail;
    verdict.error = verdict.railed ? 0.0 : real'(bin) - value;
    verdict.bad = verdict.error > BIN_LIMIT || verdict.error < -BIN_LIMIT;
    return verdict;
  endfunction

  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_pipe
    dvr_burst_if samples ();
    dvr_bin_if spectrum ();
    logic overflow_event;
    logic [BIN_IDX_W:0] overflow_count;

    dvr_fft fft (
        .clk           (clk),
        .rst_n         (rst_n),
        .samples       (samples),
        .spectrum      (spectrum),
        .overflow_event(overflow_event),
        .overflow_count(overflow_count)
    );

    // Burst driver
    initial begin
      samples.valid = 1'b0;
      samples.last  = 1'b0;
      wait (loaded && rst_n);
      @(posedge clk);
      for (int b = 0; b < num_bursts; b++) begin
        if (burst_pipe[b] != pipe) continue;
        for (int n = 0; n < FFT_SIZE; n++) begin
          if (sample_wait[b][n] > 0) begin
            samples.valid <= 1'b0;
            repeat (sample_wait[b][n]) @(posedge clk);
          end
          samples.valid <= 1'b1;
          samples.data.re <= SAMPLE_W'(sample_re[b][n]);
          samples.data.im <= SAMPLE_W'(sample_im[b][n]);
          samples.last <= n == FFT_SIZE - 1;
          samples.tag <= burst_tag_t'(burst_tag[b]);
          samples.exponent <= EXP_W'(burst_exponent[b]);
          @(posedge clk);
          while (!samples.ready) begin
            in_waits++;
            @(posedge clk);
          end
          if (n == FFT_SIZE - 1) in_last_cycle[b] = cycle;
        end
      end
      samples.valid <= 1'b0;
    end

    // Output stall
    always @(posedge clk) begin
      if (!rst_n) spectrum.ready <= 1'b0;
      else spectrum.ready <= $urandom_range(99) >= stall_percent;
    end

    // Bin monitor
    int order[$];
    int out_burst = -1;
    int out_bins = 0;
    real burst_square = 0.0;
    bit burst_rails = 0;
    bit burst_flags = 0;
    bit started = 0;

    initial begin
      wait (loaded);
      for (int b = 0; b < num_bursts; b++) if (burst_pipe[b] == pipe) order.push_back(b);
    end

    always @(posedge clk) begin
      if (rst_n && spectrum.valid && spectrum.ready) begin
        int b;
        int k;
        int bin_re;
        int bin_im;
        verdict_t re;
        verdict_t im;
        string where;

        if (out_bins == 0) begin
          if (order.size() == 0) fail($sformatf("pipe %0d: bins with no burst", pipe));
          out_burst = order.pop_front();
          burst_square = 0.0;
          burst_rails = 0;
          burst_flags = 0;
        end
        b = out_burst;
        k = int'(spectrum.index);
        bin_re = $signed(spectrum.data.re);
        bin_im = $signed(spectrum.data.im);
        where = $sformatf("pipe %0d burst %0d bin %0d", pipe, b, k);
        started = 1;

        if (spectrum.tag != burst_tag_t'(burst_tag[b])) fail({where, ": tag mismatch"});
        if (int'(spectrum.exponent) != burst_exponent[b]) fail({where, ": exponent mismatch"});

        re = judge(expect_re[b][k], bin_re);
        im = judge(expect_im[b][k], bin_im);
        if ((re.must_rail && !re.railed) || (im.must_rail && !im.railed) || re.bad || im.bad)
          fail($sformatf(
               "%s: (%0d, %0d) against (%f, %f)",
               where,
               bin_re,
               bin_im,
               expect_re[b][k],
               expect_im[b][k]
               ));
        if ((re.must_rail || im.must_rail) && !spectrum.overflow)
          fail({where, ": overflow flag missing"});
        if (spectrum.overflow && !re.railed && !im.railed)
          fail({where, ": overflow flag on a bin in range"});

        if (re.may_rail || im.may_rail) burst_rails = 1;
        if (spectrum.overflow) begin
          burst_flags = 1;
          bins_saturated++;
        end
        if (re.error * re.error > worst_bin * worst_bin)
          worst_bin = re.error < 0 ? -re.error : re.error;
        if (im.error * im.error > worst_bin * worst_bin)
          worst_bin = im.error < 0 ? -im.error : im.error;
        burst_square += re.error * re.error + im.error * im.error;
        bins_checked++;
        out_bins++;

        if (spectrum.last) begin
          real rms;
          if (out_bins != FFT_SIZE)
            fail($sformatf("pipe %0d burst %0d: %0d bins", pipe, b, out_bins));
          if (overflow_event != burst_flags)
            fail($sformatf(
                 "pipe %0d burst %0d: overflow event %0d, flags %0d",
                 pipe,
                 b,
                 overflow_event,
                 burst_flags
                 ));
          if (!burst_rails) begin
            rms = $sqrt(burst_square / FFT_SIZE);
            if (rms > RMS_LIMIT) fail($sformatf("pipe %0d burst %0d: rms error %f", pipe, b, rms));
            if (rms > worst_rms) worst_rms = rms;
            total_square += burst_square;
            bursts_scored++;
          end
          out_last_cycle[b] = cycle;
          burst_done[b] = 1;
          if (out_last_cycle[b] - in_last_cycle[b] > worst_latency)
            worst_latency = out_last_cycle[b] - in_last_cycle[b];
          out_bins = 0;
        end
      end else if (rst_n && started && spectrum.ready && !spectrum.valid && order.size() != 0) begin
        out_holes++;
      end
    end
  end

  // Completion
  initial begin
    bit all_done;
    wait (loaded && rst_n);
    do begin
      @(posedge clk);
      all_done = 1;
      for (int b = 0; b < num_bursts; b++) if (!burst_done[b]) all_done = 0;
    end while (!all_done);
    repeat (100) @(posedge clk);

    $display("bursts %0d, bins %0d, saturated bins %0d", num_bursts, bins_checked, bins_saturated);
    if (bursts_scored > 0)
      $display(
          "scored bursts %0d: rms error overall %.3f LSB, worst burst %.3f LSB",
          bursts_scored,
          $sqrt(
              total_square / (bursts_scored * FFT_SIZE)
          ),
          worst_rms
      );
    $display("largest component error on unsaturated bins %.3f LSB", worst_bin);
    $display("latency from last sample to last bin: worst %0d cycles", worst_latency);
    $display("input wait cycles %0d, output holes while a burst was pending %0d", in_waits,
             out_holes);

    if (stall_percent == 0 && worst_latency > max_latency)
      fail($sformatf("latency %0d above %0d", worst_latency, max_latency));
    if (check_rate && (in_waits != 0 || out_holes != 0)) fail("bursts did not stream without gaps");
    $display("TEST PASSED");
    $finish;
  end

endmodule
