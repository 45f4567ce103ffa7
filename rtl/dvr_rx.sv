// Dover-RX receiver top level. Flat ports only; units talk over interfaces
// inside. The register block is wired; the receive path is wired here unit by
// unit as the units land, and until then the stream rests idle.
module dvr_rx
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int NUM_STREAMS = 4
) (
    input logic clk,
    input logic rst_n,

    // Transceiver
    input  logic [NUM_CHAINS-1:0]                      adc_valid,
    input  logic [NUM_CHAINS-1:0][SAMPLE_W-1:0]        adc_i,
    input  logic [NUM_CHAINS-1:0][SAMPLE_W-1:0]        adc_q,
    output logic [GAIN_W-1:0]                          rf_gain,

    // APB4 completer
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [3:0]  pstrb,
    input  logic [2:0]  pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // AXI4-Stream manager
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [31:0] m_axis_tdata,
    output logic [3:0]  m_axis_tkeep,
    output logic        m_axis_tuser,
    output logic        m_axis_tlast,

    output logic irq
);

  initial begin
    if (NUM_CHAINS < 1 || NUM_CHAINS > MAX_CHAINS) $fatal(1, "NUM_CHAINS out of range");
    if (NUM_STREAMS < 1 || NUM_STREAMS > NUM_CHAINS) $fatal(1, "NUM_STREAMS out of range");
  end

  // Register block
  dvr_stat_if stat ();
  cfg_t cfg;
  cfg_t cfg_snapshot;
  logic restart;

  dvr_regs #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_regs (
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
      .snapshot(cfg_snapshot),
      .restart (restart),
      .irq     (irq)
  );

  // Gain index rests at the search gain until the AGC is wired
  always_ff @(posedge clk) begin
    if (!rst_n) rf_gain <= GAIN_W'(64);
    else rf_gain <= cfg.agc_search_gain;
  end

  // No receive-path events yet
  assign stat.cnt_det = 1'b0;
  assign stat.cnt_record = 1'b0;
  assign stat.cnt_acq_timeout = 1'b0;
  assign stat.cnt_hdr_crc = 1'b0;
  assign stat.cnt_unsupported = 1'b0;
  assign stat.cnt_preempt = 1'b0;
  assign stat.cnt_sig_lost = 1'b0;
  assign stat.cnt_pkt_timeout = 1'b0;
  assign stat.cnt_disabled = 1'b0;
  assign stat.cnt_internal = 1'b0;
  assign stat.cnt_pay_crc = 1'b0;
  assign stat.cnt_trunc = 1'b0;
  assign stat.cnt_lost_det = 1'b0;
  assign stat.cnt_long_plateau = 1'b0;
  assign stat.cnt_fft_ovf = 1'b0;
  assign stat.cnt_drop = 1'b0;
  assign stat.cnt_sat = '0;
  assign stat.irq_record = 1'b0;
  assign stat.irq_hdr_crc = 1'b0;
  assign stat.irq_pay_crc = 1'b0;
  assign stat.irq_abort = 1'b0;
  assign stat.irq_truncated = 1'b0;
  assign stat.irq_lost_det = 1'b0;
  assign stat.irq_dropped = 1'b0;
  assign stat.irq_fft_overflow = 1'b0;
  assign stat.armed = 1'b0;
  assign stat.on_air = 1'b0;
  assign stat.in_flight = '0;
  assign stat.gain = rf_gain;
  assign stat.out_words = '0;
  assign stat.detect = 1'b0;

  // Stream idle until the receive path and output buffer are wired. The
  // sample inputs and the configuration have no load yet, so their
  // unused-signal warning is waived here.
  assign m_axis_tvalid = 1'b0;
  assign m_axis_tdata = '0;
  assign m_axis_tkeep = '0;
  assign m_axis_tuser = 1'b0;
  assign m_axis_tlast = 1'b0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{adc_valid, adc_i, adc_q, m_axis_tready, cfg, cfg_snapshot, restart};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
