// Dover-RX receiver top level. Flat ports only; units talk over interfaces
// inside. The receive path is wired here unit by unit as the units land, and
// until then the outputs rest at their idle values.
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

  // Outputs at rest until the receive path and host side are wired. The
  // inputs have no load yet, so their unused-signal warning is waived here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{clk, rst_n, adc_valid, adc_i, adc_q, psel, penable, pwrite, paddr,
                           pwdata, pstrb, pprot, m_axis_tready};
  /* verilator lint_on UNUSEDSIGNAL */

  assign rf_gain = '0;
  assign prdata = '0;
  assign pready = 1'b1;
  assign pslverr = 1'b1;
  assign m_axis_tvalid = 1'b0;
  assign m_axis_tdata = '0;
  assign m_axis_tkeep = '0;
  assign m_axis_tuser = 1'b0;
  assign m_axis_tlast = 1'b0;
  assign irq = 1'b0;

endmodule
