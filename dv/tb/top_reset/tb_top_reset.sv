// Reset behaviour of dvr_rx at its ports, in either build
module tb_top_reset
  import dvr_pkg::*;
  import dvr_tb_pkg::*;
#(
    parameter int NUM_CHAINS  = 4,
    parameter int NUM_STREAMS = 4
);

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_AGC = 12'h014;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [11:0] REG_CNT_DROP = 12'h07C;

  localparam logic [31:0] ID_VALUE = {16'h4456, 8'h01, 4'(NUM_STREAMS), 4'(NUM_CHAINS)};
  localparam logic [31:0] CTRL_RESET = 32'((2 ** NUM_CHAINS - 1) << 4);
  localparam logic [31:0] STATUS_RESET = 32'h0000_4000;
  localparam logic [31:0] AGC_RESET = 32'h0014_4014;
  localparam int GAIN_RESET = 64;

  dvr_rx_harness #(
      .NUM_CHAINS     (NUM_CHAINS),
      .NUM_STREAMS    (NUM_STREAMS),
      .WATCHDOG_CYCLES(200_000)
  ) harness ();

  int checks = 0;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) test_fail(what);
  endfunction

  // Stream idle, irq low and the search gain on rf_gain
  task automatic check_idle(int cycles, string label);
    repeat (cycles) begin
      @(negedge harness.clk);
      check(harness.m_axis_tvalid === 1'b0, {label, ": m_axis_tvalid not low"});
      check(harness.irq === 1'b0, {label, ": irq not low"});
      check(harness.rf_gain === 7'(GAIN_RESET), $sformatf("%s: rf_gain %0d", label, harness.rf_gain
            ));
    end
  endtask

  // Checks a response against the register map
  task automatic check_response(bit write, logic [11:0] address, logic [31:0] data, bit error,
                                bit expect_error, logic [31:0] expected, string label);
    check(error == expect_error, $sformatf(
          "%s: access to %h gave PSLVERR %0b", label, address, error));
    if (!write)
      check(data === expected, $sformatf(
            "%s: read of %h gave %h, expected %h", label, address, data, expected));
  endtask

  // The sample strobe, tready and the APB setup phase must all sit in the
  // first cycle out of reset, or the test does not test what it says
  task automatic check_first_cycle(string label, bit access_phase = 0);
    @(posedge harness.clk);
    check(harness.rst_n === 1'b1 && harness.psel === 1'b1 && harness.penable === access_phase, {
          label, ": APB access not in the first cycle after reset"});
    check(harness.adc_valid === '1, {label, ": no sample strobe in the first cycle after reset"});
    check(harness.m_axis_tready === 1'b1, {label, ": tready low in the first cycle after reset"});
  endtask

  task automatic reset_with_first_cycle_access(
      bit write, logic [11:0] address, logic [31:0] wdata, logic [3:0] strobe,
      logic [2:0] protection, bit expect_error, logic [31:0] expected, string label);
    logic [31:0] data;
    bit error;

    harness.host.set_backpressure(1000, 7);
    harness.reset(12, 1);
    fork
      harness.apb.access(write, address, wdata, strobe, protection, data, error);
      check_first_cycle(label);
      check_idle(600, label);
    join
    check_response(write, address, data, error, expect_error, expected, label);
    check(harness.apb.last_wait_states == 0, {label, ": first access had wait states"});
  endtask

  task automatic access_check(bit write, logic [11:0] address, logic [31:0] wdata,
                              logic [3:0] strobe, logic [2:0] protection, bit expect_error,
                              logic [31:0] expected);
    logic [31:0] data;
    bit error;
    harness.apb.access(write, address, wdata, strobe, protection, data, error);
    check_response(write, address, data, error, expect_error, expected, "access");
  endtask

  initial begin
    logic [31:0] data;
    bit error;

    // Power-up reset
    reset_with_first_cycle_access(0, REG_ID, 32'h0, 4'h0, 3'b000, 0, ID_VALUE, "power-up");

    // Reset values, unmapped offsets, read-only registers and empty strobes
    access_check(0, REG_CTRL, 32'h0, 4'h0, 3'b001, 0, CTRL_RESET);
    access_check(0, REG_STATUS, 32'h0, 4'h0, 3'b010, 0, STATUS_RESET);
    access_check(0, REG_AGC, 32'h0, 4'h0, 3'b100, 0, AGC_RESET);
    access_check(0, REG_IRQ_STATUS, 32'h0, 4'h0, 3'b000, 0, 32'h0);
    access_check(0, REG_ID | 12'h2, 32'h0, 4'h0, 3'b111, 0, ID_VALUE);
    access_check(1, 12'h024, 32'hFFFF_FFFF, 4'hF, 3'b000, 1, 32'h0);
    access_check(0, 12'h03C, 32'h0, 4'h0, 3'b000, 1, 32'h0);
    access_check(0, 12'h800, 32'h0, 4'h0, 3'b000, 1, 32'h0);
    access_check(1, REG_ID, 32'h0, 4'hF, 3'b000, 1, 32'h0);
    access_check(1, REG_STATUS, 32'hFFFF_FFFF, 4'h3, 3'b000, 1, 32'h0);
    access_check(1, REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'h0, 3'b000, 0, 32'h0);
    access_check(0, REG_IRQ_ENABLE, 32'h0, 4'h0, 3'b000, 0, 32'h0);
    access_check(0, REG_CNT_DROP, 32'h0, 4'h0, 3'b000, 0, 32'h0);
    check_idle(100, "after accesses");

    // Reset in mid-traffic: noise on the air, random backpressure, and the
    // reset arriving in the access phase of a read, which must wait through it
    harness.host.set_backpressure(500, 11);
    harness.xcvr.idle_sigma = 0.05;
    harness.wait_cycles(1500);
    fork
      harness.apb.access(0, REG_STATUS, 32'h0, 4'h0, 3'b000, data, error);
      begin
        @(negedge harness.clk);
        harness.rst_n = 1'b0;
        harness.xcvr.idle_sigma = 0.0;
        harness.host.set_backpressure(1000, 13);
        harness.release_reset(10, 1);
        check_first_cycle("mid-traffic", 1);
      end
    join
    check_response(0, REG_STATUS, data, error, 0, STATUS_RESET, "mid-traffic");
    check(harness.apb.last_in_reset, "mid-traffic: read did not span the reset");
    check(harness.apb.last_wait_states == 0, "mid-traffic: read waited after reset");
    check(harness.host.current == null, "host kept a partial packet across reset");
    check_idle(600, "mid-traffic");

    // Short reset, write in the first cycle
    reset_with_first_cycle_access(1, 12'h028, 32'h5A5A_5A5A, 4'hF, 3'b011, 1, 32'h0, "short reset");
    access_check(0, REG_STATUS, 32'h0, 4'h0, 3'b000, 0, STATUS_RESET);

    // Model-case path on an empty case: silence in, no packet out
    begin
      string dir;
      int fd;
      int mismatches;
      dir = outdir();
      fd  = $fopen({dir, "/wave.txt"}, "w");
      $fdisplay(fd, "chains %0d samples 3000", NUM_CHAINS);
      repeat (3000) begin
        for (int c = 0; c < 2 * NUM_CHAINS; c++) $fwrite(fd, "0.0 ");
        $fdisplay(fd, "");
      end
      $fclose(fd);
      fd = $fopen({dir, "/expect.txt"}, "w");
      $fdisplay(fd, "packets 0");
      $fclose(fd);
      fd = $fopen({dir, "/config.txt"}, "w");
      $fdisplay(fd, "write 034 00000000");
      $fclose(fd);
      harness.run_case(dir, mismatches, 2000);
      check(mismatches == 0, "empty case produced packets");
      check_idle(10, "empty case");
    end

    check(harness.host.framing_errors == 0, "framing errors on the stream");
    check(harness.host.reset_beats == 0, "stream transfer during reset");
    $display("top_reset: %0d checks, %0d APB accesses, %0d error responses, %0d stream beats",
             checks, harness.apb.accesses, harness.apb.error_responses, harness.host.beats);
    test_pass();
  end

endmodule
