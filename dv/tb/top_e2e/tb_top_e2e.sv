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
  // the search gain, from 200 sets after the last gain change or hold
  localparam int DC_SETTLED_SETS = 200;
  localparam int DC_MIN_SETS = 2000;
  localparam real DC_MEAN_LIMIT = 3.0;
  localparam logic [6:0] SEARCH_GAIN = 7'd64;

  int dc_since = 0;
  int dc_sets = 0;
  longint dc_sum[NUM_CHAINS][2];
  logic [6:0] dc_gain_seen = SEARCH_GAIN;

  initial foreach (dc_sum[c, rail]) dc_sum[c][rail] = 0;

  // The synthesized netlist (DVR_GATE) has no raw samples to watch, so
  // interferer_dc fails there for lack of sets.
`ifndef DVR_GATE
  always @(posedge harness.clk) begin
    if (harness.dut.rf_gain != dc_gain_seen || harness.dut.dc_busy) begin
      dc_since <= 0;
    end else if (harness.dut.raw.valid) begin
      if (dc_since < DC_SETTLED_SETS) begin
        dc_since <= dc_since + 1;
      end else if (harness.dut.rf_gain < SEARCH_GAIN) begin
        dc_sets <= dc_sets + 1;
        for (int c = 0; c < NUM_CHAINS; c++) begin
          dc_sum[c][0] <= dc_sum[c][0] + longint'(harness.dut.raw.data[c].re);
          dc_sum[c][1] <= dc_sum[c][1] + longint'(harness.dut.raw.data[c].im);
        end
      end
    end
    dc_gain_seen <= harness.dut.rf_gain;
  end
`endif

  task automatic check_dc_removed(ref int mismatches);
    if (dc_sets < DC_MIN_SETS) begin
      mismatches++;
      $display("MISMATCH dc: %0d sets at a held gain below the search gain, need %0d", dc_sets,
               DC_MIN_SETS);
      return;
    end
    for (int c = 0; c < NUM_CHAINS; c++) begin
      real mean_re = real'(dc_sum[c][0]) / real'(dc_sets);
      real mean_im = real'(dc_sum[c][1]) / real'(dc_sets);
      $display("dc: chain %0d offset %.1f %.1f LSB, mean after removal %.2f %.2f LSB over %0d sets",
               c, harness.xcvr.dc_i[c], harness.xcvr.dc_q[c], mean_re, mean_im, dc_sets);
      if (mean_re > DC_MEAN_LIMIT || mean_re < -DC_MEAN_LIMIT || mean_im > DC_MEAN_LIMIT
          || mean_im < -DC_MEAN_LIMIT) begin
        mismatches++;
        $display("MISMATCH dc: chain %0d keeps more than %.1f LSB of DC at the held gain", c,
                 DC_MEAN_LIMIT);
      end
    end
  endtask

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

    // Every chain clips while the AGC steps down from the search gain
    if (scenario == "saturation") begin
      logic [31:0] count;
      for (int chain = 0; chain < NUM_CHAINS; chain++) begin
        harness.apb.read(REG_CNT_SAT0 + 12'(4 * chain), count);
        $display("saturation: CNT_SAT%0d reads %0d", chain, count);
        if (count == 0) begin
          mismatches++;
          $display("MISMATCH counters: CNT_SAT%0d reads 0", chain);
        end
      end
    end

    // The DC offset of the transceiver is removed at the gain the interferer holds
    if (scenario == "interferer_dc") check_dc_removed(mismatches);

    if (mismatches != 0)
      test_fail($sformatf("%s: %0d mismatches against the model", scenario, mismatches));
    test_pass();
  end

endmodule
