// Top-level harness: dvr_rx with its transceiver, host, APB driver and watchdog
module dvr_rx_harness
  import dvr_pkg::*;
  import dvr_tb_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int NUM_STREAMS = 4,
    parameter longint WATCHDOG_CYCLES = 2_000_000
);

  localparam time HALF_PERIOD = 8333ps;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [NUM_CHAINS-1:0] adc_valid;
  logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_i;
  logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_q;
  logic [GAIN_W-1:0] rf_gain;

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [31:0] m_axis_tdata;
  logic [3:0] m_axis_tkeep;
  logic m_axis_tuser;
  logic m_axis_tlast;

  logic irq;

  always #HALF_PERIOD clk = ~clk;

  dvr_rx #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_i        (adc_i),
      .adc_q        (adc_q),
      .rf_gain      (rf_gain),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .irq          (irq)
  );

  dvr_xcvr_model #(
      .NUM_CHAINS(NUM_CHAINS)
  ) xcvr (
      .clk      (clk),
      .adc_valid(adc_valid),
      .adc_i    (adc_i),
      .adc_q    (adc_q),
      .rf_gain  (rf_gain)
  );

  dvr_axis_host host (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tkeep (m_axis_tkeep),
      .tuser (m_axis_tuser),
      .tlast (m_axis_tlast)
  );

  dvr_apb_driver apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  dvr_watchdog #(.DEFAULT_CYCLES(WATCHDOG_CYCLES)) watchdog (.clk(clk));

  dvr_scoreboard scoreboard = new(NUM_CHAINS, NUM_STREAMS);

  // Record time base: cycle 0 is the first cycle out of reset, and the
  // transceiver cycle count at that point is kept for detection times
  longint reset_xcvr_cycle = 0;
  longint packets_at_reset = 0;

  // Run-time knobs, applied only when given so that a test's own settings at
  // time 0 are not overwritten
  initial begin
    int value;
    if ($value$plusargs("host_ready=%d", value))
      host.set_backpressure(value, plusarg_int("host_seed", 1));
    if ($value$plusargs("rssi_tol=%d", value)) scoreboard.rssi_tol = value;
    if ($value$plusargs("sinr_tol=%d", value)) scoreboard.sinr_tol = value;
    if ($value$plusargs("cfo_tol_hz=%d", value)) scoreboard.cfo_tol_hz = value;
    if ($value$plusargs("sco_tol=%d", value)) scoreboard.sco_tol = value;
    if ($value$plusargs("det_late=%d", value)) scoreboard.det_late = value;
  end

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Drives rst_n low on the next falling edge
  task automatic assert_reset();
    @(negedge clk);
    rst_n = 1'b0;
  endtask

  // Releases rst_n on a falling edge after the given cycles and returns there,
  // so an access started right after the call lands in the first cycle out of
  // reset. With align_strobe that cycle also carries a sample strobe of chain 0.
  task automatic release_reset(int cycles = 8, bit align_strobe = 0);
    repeat (cycles) @(negedge clk);
    if (align_strobe) begin
      @(posedge clk iff adc_valid[0]);
      repeat (CYCLES_PER_SAMPLE) @(negedge clk);
    end
    rst_n = 1'b1;
    reset_xcvr_cycle = xcvr.cycle;
    packets_at_reset = host.packets_seen;
  endtask

  task automatic reset(int cycles = 8, bit align_strobe = 0);
    assert_reset();
    release_reset(cycles, align_strobe);
  endtask

  // Plays one model case from a folder: config.txt, wave.txt and expect.txt.
  // Returns the number of mismatches once every expected packet has arrived
  // and a quiet tail has passed, or after drain_cycles past the end of the wave.
  task automatic run_case(input string dir, output int mismatches, input int drain_cycles = 20000,
                          input int tail_cycles = 2000);
    dvr_expect_file expect_file = new();
    dvr_wave wave = new();
    string error;

    if (file_exists({dir, "/config.txt"})) apb.apply_config({dir, "/config.txt"});

    error = expect_file.read({dir, "/expect.txt"});
    if (error != "") test_fail(error);
    error = wave.read({dir, "/wave.txt"});
    if (error != "") test_fail(error);
    if (wave.chains != NUM_CHAINS)
      test_fail($sformatf(
                "%s/wave.txt has %0d chains, the build has %0d", dir, wave.chains, NUM_CHAINS));

    xcvr.clear_statistics();
    scoreboard.load(expect_file.packets);
    scoreboard.first_seq = int'(host.packets_seen - packets_at_reset);

    // The isolating fork keeps disable fork away from the caller's own threads
    fork
      begin
        fork
          begin
            dvr_packet packet;
            forever begin
              host.packets.get(packet);
              void'(scoreboard.check(packet));
            end
          end
          begin
            fork
              begin
                @(posedge clk iff xcvr.play_index == 0);
                scoreboard.det_offset = xcvr.play_start_cycle - reset_xcvr_cycle;
              end
            join_none
            xcvr.play(wave);
            for (int i = 0; i < drain_cycles && !scoreboard.done(); i++) @(negedge clk);
            wait_cycles(tail_cycles);
          end
        join_any
        disable fork;
      end
    join

    $display("xcvr: %0d clipped samples, %0d gain changes", xcvr.total_clipped(),
             xcvr.gain_history.size());
    mismatches = scoreboard.report({"case ", dir});
  endtask

endmodule
