// Top-level cases against the model, chosen with +scenario=NAME
module tb_top_e2e
  import dvr_pkg::*;
  import dvr_tb_pkg::*;
#(
    parameter int NUM_CHAINS  = 4,
    parameter int NUM_STREAMS = 4
);

  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [31:0] STATUS_RESET = 32'h0000_4000;
  localparam logic [11:0] REG_CNT_SAT0 = 12'h080;
  localparam int LATENCY_LIMIT = 1200;

  dvr_rx_harness #(
      .NUM_CHAINS     (NUM_CHAINS),
      .NUM_STREAMS    (NUM_STREAMS),
      .WATCHDOG_CYCLES(40_000_000)
  ) harness ();

  string scenario;

  // DC left in the front end's raw output while the search holds a gain below
  // the search gain, from 200 sets after the last gain change or hold, kept
  // apart for normal and narrow mode
  localparam int DC_SETTLED_SETS = 200;
  localparam int DC_MIN_SETS = 2000;
  localparam real DC_MEAN_LIMIT = 3.0;
  localparam logic [6:0] SEARCH_GAIN = 7'd64;
  localparam int MODES = 2;
  localparam string MODE_NAME[MODES] = '{"normal", "narrow"};

  int dc_since = 0;
  int dc_sets[MODES];
  longint dc_sum[MODES][NUM_CHAINS][2];
  real dc_gain_sum[MODES];
  logic [6:0] dc_gain_seen = SEARCH_GAIN;

  initial begin
    foreach (dc_sets[mode]) dc_sets[mode] = 0;
    foreach (dc_gain_sum[mode]) dc_gain_sum[mode] = 0.0;
    foreach (dc_sum[mode, c, rail]) dc_sum[mode][c][rail] = 0;
  end

  // The synthesized netlist (DVR_GATE) has no raw samples to watch, so
  // interferer_dc fails there for lack of sets.
`ifndef DVR_GATE
  always @(posedge harness.clk) begin
    int mode;
    mode = int'(harness.dut.cfg.narrow);
    if (harness.dut.rf_gain != dc_gain_seen || harness.dut.dc_busy) begin
      dc_since <= 0;
    end else if (harness.dut.raw.valid) begin
      if (dc_since < DC_SETTLED_SETS) begin
        dc_since <= dc_since + 1;
      end else if (harness.dut.rf_gain < SEARCH_GAIN) begin
        dc_sets[mode] <= dc_sets[mode] + 1;
        dc_gain_sum[mode] <= dc_gain_sum[mode] + real'(harness.dut.rf_gain);
        for (int c = 0; c < NUM_CHAINS; c++) begin
          dc_sum[mode][c][0] <= dc_sum[mode][c][0] + longint'(harness.dut.raw.data[c].re);
          dc_sum[mode][c][1] <= dc_sum[mode][c][1] + longint'(harness.dut.raw.data[c].im);
        end
      end
    end
    dc_gain_seen <= harness.dut.rf_gain;
  end
`endif

  // The offset is given at gain 64 with its slope per gain step, and the mean
  // gain of the measured sets shows where the offset stood
  task automatic check_dc_removed(ref int mismatches);
    for (int mode = 0; mode < MODES; mode++) begin
      real gain;
      if (dc_sets[mode] < DC_MIN_SETS) begin
        mismatches++;
        $display("MISMATCH dc: %0d sets at a held gain below the search gain in %s mode, need %0d",
                 dc_sets[mode], MODE_NAME[mode], DC_MIN_SETS);
        continue;
      end
      gain = dc_gain_sum[mode] / real'(dc_sets[mode]);
      for (int c = 0; c < NUM_CHAINS; c++) begin
        real mean_re = real'(dc_sum[mode][c][0]) / real'(dc_sets[mode]);
        real mean_im = real'(dc_sum[mode][c][1]) / real'(dc_sets[mode]);
        $display(
            "dc %s: chain %0d offset %.1f %.1f LSB at mean gain %.1f, mean after removal %.2f %.2f LSB over %0d sets",
            MODE_NAME[mode], c, harness.xcvr.dc_i[c] + harness.xcvr.dc_slope_i[c] * (gain - 64.0),
            harness.xcvr.dc_q[c] + harness.xcvr.dc_slope_q[c] * (gain - 64.0), gain, mean_re,
            mean_im, dc_sets[mode]);
        if (mean_re > DC_MEAN_LIMIT || mean_re < -DC_MEAN_LIMIT || mean_im > DC_MEAN_LIMIT
            || mean_im < -DC_MEAN_LIMIT) begin
          mismatches++;
          $display(
              "MISMATCH dc: chain %0d keeps more than %.1f LSB of DC at the held gain in %s mode",
              c, DC_MEAN_LIMIT, MODE_NAME[mode]);
        end
      end
    end
  endtask

  // Saturation steps: the gain falls by AGC.SAT_STEP (its reset value), or to
  // 0, outside a detection while the transceiver has clipped since the last
  // change. Counted per mode.
  localparam int SAT_STEP = 20;

  int sat_steps[MODES];
  logic [6:0] step_gain_seen = SEARCH_GAIN;
  logic step_det_seen = 1'b0;
  longint step_clipped = 0;

  initial foreach (sat_steps[mode]) sat_steps[mode] = 0;

  always @(posedge harness.clk) begin
    longint clipped;
    clipped = harness.xcvr.total_clipped();
    if (clipped < step_clipped) step_clipped = 0;
    if (harness.rst_n && harness.dut.rf_gain != step_gain_seen) begin
      int expected;
      expected = int'(step_gain_seen) > SAT_STEP ? int'(step_gain_seen) - SAT_STEP : 0;
      if (!step_det_seen && int'(harness.dut.rf_gain) == expected && clipped > step_clipped)
        sat_steps[int'(harness.dut.cfg.narrow)]++;
      step_clipped = clipped;
    end
    step_gain_seen <= harness.dut.rf_gain;
    step_det_seen  <= harness.dut.det_valid;
  end

  task automatic check_saturation_steps(int wanted[MODES], ref int mismatches);
    for (int mode = 0; mode < MODES; mode++) begin
      $display("saturation steps in %s mode: %0d, at least %0d wanted", MODE_NAME[mode],
               sat_steps[mode], wanted[mode]);
      if (sat_steps[mode] < wanted[mode]) begin
        mismatches++;
        $display("MISMATCH agc: %0d saturation steps in %s mode, expected at least %0d",
                 sat_steps[mode], MODE_NAME[mode], wanted[mode]);
      end
    end
  endtask

  // Fine boundaries of a packet on air that arrive while a preempting detection
  // is in flight, from its decision to its det_valid. The preempt_loss case
  // prints every boundary and preempting decision, because its arrival is
  // placed by their cycles.
  int boundaries_in_flight = 0;

  always @(posedge harness.clk) begin
    if (harness.rst_n && scenario == "preempt_loss") begin
      if (harness.dut.boundary_valid)
        $display("preempt_loss: fine boundary at cycle %0d", harness.xcvr.cycle);
      if (harness.dut.u_agc_det.held && harness.dut.u_agc_det.room && harness.dut.u_agc_det.on_air)
        $display("preempt_loss: preempting decision at cycle %0d", harness.xcvr.cycle);
    end
    if (harness.rst_n && harness.dut.boundary_valid && harness.dut.u_agc_det.on_air &&
        harness.dut.u_agc_det.in_flight) begin
      boundaries_in_flight++;
      $display("boundary with a detection in flight at cycle %0d", harness.xcvr.cycle);
    end
  end

  function automatic real noise_sigma(string plan);
    int fd;
    string line;
    string folder;
    int values[3];
    real sigma;
    sigma = 0.0;
    fd = $fopen(plan, "r");
    if (fd == 0) test_fail({"cannot open ", plan});
    if ($fgets(line, fd) != 0)
      void'($sscanf(line, "%s %d %d %d %f", folder, values[0], values[1], values[2], sigma));
    $fclose(fd);
    return sigma;
  endfunction

  // Packets that were complete before the reset must match the start of the
  // traffic case. The one cut by the reset is dropped by the host.
  task automatic score_before_reset(string dir);
    dvr_expect_file expect_file = new();
    dvr_scoreboard scoreboard;
    dvr_packet packet;
    string error;
    error = expect_file.read({dir, "/expect.txt"});
    if (error != "") test_fail(error);
    scoreboard = new(NUM_CHAINS, NUM_STREAMS);
    scoreboard.load(expect_file.packets);
    scoreboard.det_late = 0;
    while (harness.host.packets.try_get(packet) > 0) void'(scoreboard.check(packet));
    if (scoreboard.received == 0) test_fail("reset case: no packet was complete before the reset");
    if (scoreboard.mismatches != 0)
      test_fail($sformatf(
                "reset case: %0d mismatches in the packets before the reset", scoreboard.mismatches
                ));
  endtask

  // Reset while packets are on air and in the stream, with an APB read, a
  // sample strobe and tready all in the first cycle after it
  task automatic reset_in_traffic(string dir);
    logic [31:0] data;
    bit error;
    bit on_time;
    longint beats_before;

    harness.apb.apply_config({dir, "/config.txt"});
    harness.xcvr.idle_sigma = noise_sigma({dir, "/../plan.txt"});
    fork
      harness.xcvr.play_file({dir, "/wave.txt"});
    join_none

    // Wait for the second packet to be part way out of the stream
    harness.host.set_backpressure(600, 5);
    fork
      begin
        harness.host.wait_packets(harness.host.packets_seen + 1, 300_000);
        do
        @(negedge harness.clk);
        while (harness.host.current == null || harness.host.current.payload.size() < 8);
      end
      harness.wait_cycles(300_000);
    join_any
    disable fork;
    if (harness.host.current == null)
      test_fail("reset case: the stream never carried a second packet to interrupt");
    beats_before = harness.host.beats;

    harness.assert_reset();
    harness.host.set_backpressure(1000, 9);
    harness.release_reset(10, 1);
    fork
      harness.apb.access(0, REG_STATUS, 32'h0, 4'h0, 3'b000, data, error);
      begin
        @(posedge harness.clk);
        on_time = harness.rst_n === 1'b1 && harness.psel === 1'b1 && harness.penable === 1'b0 &&
            harness.adc_valid[0] === 1'b1 && harness.m_axis_tready === 1'b1;
      end
    join
    if (!on_time) test_fail("reset case: APB access, strobe or tready missed the first cycle");
    if (error || data !== STATUS_RESET || harness.apb.last_wait_states != 0)
      test_fail($sformatf(
                "reset case: first read of STATUS gave %h, error %0b, %0d wait states",
                data,
                error,
                harness.apb.last_wait_states
                ));
    if (harness.host.current != null) test_fail("reset case: host kept a partial packet");
    score_before_reset(dir);

    // The rest of the capture plays into a disabled receiver
    harness.xcvr.wait_ticket(harness.xcvr.tickets_issued);
    harness.wait_cycles(3000);
    if (harness.host.beats != beats_before) test_fail("reset case: stream beats after the reset");
    $display("reset case: reset after %0d beats, stream idle after it", beats_before);
  endtask

  initial begin
    int mismatches;
    string dir;

    dir = outdir();
    if (!$value$plusargs("scenario=%s", scenario)) test_fail("no +scenario given");
    harness.reset();
    if (scenario == "reset") begin
      reset_in_traffic({dir, "/traffic/case00"});
      harness.host.set_backpressure(1000, 1);
    end
    harness.run_plan(dir, mismatches);

    if (scenario == "latency" || scenario == "latency_full" || scenario == "max_packet") begin
      int limit;
      limit = plusarg_int("latency_limit", LATENCY_LIMIT);
      foreach (harness.latency_cycles[i]) begin
        if (harness.latency_cycles[i] > limit) begin
          mismatches++;
          $display("MISMATCH latency %s: %0d cycles, limit %0d", harness.latency_labels[i],
                   harness.latency_cycles[i], limit);
        end
      end
      if (harness.latency_cycles.size() == 0) test_fail("no latency measured");
    end

    // Every chain clips while the AGC steps down from the search gain, in
    // normal and in narrow mode
    if (scenario == "saturation" || scenario == "saturation_narrow") begin
      logic [31:0] count;
      int wanted[MODES];
      wanted = scenario == "saturation" ? '{1, 1} : '{0, 3};
      check_saturation_steps(wanted, mismatches);
      for (int chain = 0; chain < NUM_CHAINS; chain++) begin
        harness.apb.read(REG_CNT_SAT0 + 12'(4 * chain), count);
        $display("saturation: CNT_SAT%0d reads %0d", chain, count);
        if (count == 0) begin
          mismatches++;
          $display("MISMATCH counters: CNT_SAT%0d reads 0", chain);
        end
      end
    end

    // The DC offset of the transceiver is removed at the gain the interferer
    // holds, and the clipping interferer steps the gain down in both modes
    if (scenario == "interferer_dc") begin
      check_dc_removed(mismatches);
      check_saturation_steps('{1, 1}, mismatches);
    end

    // The old packet's fine boundary must have come with the preemption in flight
    if (scenario == "preempt_loss") begin
      $display("preempt_loss: %0d boundaries with a detection in flight", boundaries_in_flight);
      if (boundaries_in_flight == 0) begin
        mismatches++;
        $display("MISMATCH preempt_loss: no fine boundary with the preemption in flight");
      end
    end

    if (mismatches != 0)
      test_fail($sformatf("%s: %0d mismatches against the model", scenario, mismatches));
    test_pass();
  end

endmodule
