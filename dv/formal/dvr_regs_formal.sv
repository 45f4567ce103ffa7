// Register block: APB4 completer handshake against any compliant requester, and
// a snapshot that changes only in the cycle after a detection
module dvr_regs_formal
  import dvr_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic [19:0] events,
    input logic [ 7:0] irq_events,
    input logic        detect
);

  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  cfg_t        cfg;
  cfg_t        snapshot;
  logic        restart;
  logic        irq;

  dvr_stat_if stat ();

  assign stat.cnt_det = events[0];
  assign stat.cnt_record = events[1];
  assign stat.cnt_acq_timeout = events[2];
  assign stat.cnt_hdr_crc = events[3];
  assign stat.cnt_unsupported = events[4];
  assign stat.cnt_preempt = events[5];
  assign stat.cnt_sig_lost = events[6];
  assign stat.cnt_pkt_timeout = events[7];
  assign stat.cnt_disabled = events[8];
  assign stat.cnt_internal = events[9];
  assign stat.cnt_pay_crc = events[10];
  assign stat.cnt_trunc = events[11];
  assign stat.cnt_lost_det = events[12];
  assign stat.cnt_long_plateau = events[13];
  assign stat.cnt_fft_ovf = events[14];
  assign stat.cnt_drop = events[15];
  assign stat.cnt_sat = events[19:16];
  assign stat.irq_record = irq_events[0];
  assign stat.irq_hdr_crc = irq_events[1];
  assign stat.irq_pay_crc = irq_events[2];
  assign stat.irq_abort = irq_events[3];
  assign stat.irq_truncated = irq_events[4];
  assign stat.irq_lost_det = irq_events[5];
  assign stat.irq_dropped = irq_events[6];
  assign stat.irq_fft_overflow = irq_events[7];
  assign stat.armed = events[0];
  assign stat.on_air = events[1];
  assign stat.in_flight = events[4:2];
  assign stat.gain = events[11:5];
  assign stat.out_words = events[19:8];
  assign stat.detect = detect;

  dvr_regs #(
      .NUM_CHAINS (2),
      .NUM_STREAMS(2)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .stat    (stat),
      .cfg     (cfg),
      .snapshot(snapshot),
      .restart (restart),
      .irq     (irq)
  );

  // Previous cycle
  logic        started = 1'b0;
  logic        past_rst_n;
  logic        past_setup;
  logic        past_write_access;
  logic        past_detect;
  logic [52:0] past_request;
  cfg_t        past_cfg;
  cfg_t        past_snapshot;
  logic [ 7:0] past_irq_enable;
  logic        access;
  logic [52:0] request;

  assign access  = psel && penable;
  assign request = {pwrite, paddr, pwdata, pstrb, pprot, 1'b0};

  always_ff @(posedge clk) begin
    started <= 1'b1;
    past_rst_n <= rst_n;
    past_setup <= psel && !penable;
    past_write_access <= rst_n && access && pwrite;
    past_detect <= detect;
    past_request <= request;
    past_cfg <= cfg;
    past_snapshot <= snapshot;
    past_irq_enable <= dut.irq_enable;
  end

  // Requester: setup then access with the request held, no access without setup
  always_comb begin
    if (!started) assume (!rst_n);
    if (penable) assume (psel);
    if (started && past_rst_n && rst_n) begin
      if (past_setup) assume (access && request == past_request);
      if (access) assume (past_setup);
    end
  end

  always_comb begin
    if (started && rst_n) begin
      // Completer: no wait state, error and read data only in the access phase
      assert (pready);
      if (!access) assert (!pslverr && prdata == '0);
      if (access && pwrite) assert (prdata == '0);
      if (pslverr) assert (prdata == '0);
      assert (irq == |(dut.irq_status & dut.irq_enable));

      // Registers written only at the end of a write access
      if (past_rst_n && !past_write_access) begin
        assert (cfg == past_cfg);
        assert (dut.irq_enable == past_irq_enable);
        assert (!restart);
      end

      // Snapshot taken only at detection, from the live configuration
      if (past_rst_n && !past_detect) assert (snapshot == past_snapshot);
      if (past_rst_n && past_detect) assert (snapshot == past_cfg);
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n && past_rst_n) begin
      cover (past_detect && snapshot != past_snapshot && past_write_access);
      cover (access && pslverr);
      cover (access && !pwrite && prdata != '0);
      cover (restart);
    end
  end

endmodule
