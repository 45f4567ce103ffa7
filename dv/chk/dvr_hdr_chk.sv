// Header unit checks: one-cycle results, symbol count bounds, bit framing
module dvr_hdr_chk
  import dvr_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic                    in_ready,
    input logic                    in_last,
    input logic        [TAG_W-1:0] in_tag,
    input logic                    flush_valid,
    input logic        [TAG_W-1:0] flush_tag,
    input logic                    result_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the CRC flag has no rule here
    input hdr_result_t             result_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [SYM_W-1:0] num_sym,
    input logic        [      2:0] num_ltf
);

  localparam int RESULT_LATENCY = 16;

  // Header framing
  int taken;
  int waiting;
  logic [TAG_W-1:0] header_tag;
  logic dropped;
  always_comb begin
    if (taken != 0 || waiting != 0) dropped = flush_valid && flush_tag == header_tag;
    else dropped = flush_valid && in_valid && in_ready && flush_tag == in_tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken   <= 0;
      waiting <= 0;
    end else begin
      if (dropped) taken <= 0;
      else if (in_valid && in_ready) taken <= in_last ? 0 : taken + 1;
      if (in_valid && in_ready && taken == 0) header_tag <= in_tag;
      if (in_valid && in_ready && in_last && !dropped) waiting <= 1;
      else if (result_valid || dropped) waiting <= 0;
      else if (waiting > 0) waiting <= waiting + 1;
    end
  end

  a_last_on_bit_47 :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_ready && !dropped |-> in_last == (taken == HDR_BITS - 1));
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n) waiting <= RESULT_LATENCY);
  a_result_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |=> !result_valid);

  // Derived values
  int streams;
  int bits;
  int per_symbol;
  assign streams = int'(result_data.fields.nss_m1) + 1;
  assign bits = 8 * int'(result_data.fields.length) + TAIL_BITS * streams;
  assign per_symbol = streams * int'(MCS_TABLE[result_data.fields.mcs[2:0]].dbps);

  a_num_ltf :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> num_ltf == ltf_count(
      result_data.fields.nss_m1
  ));
  a_num_sym_covers :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && result_data.supported |-> int'(num_sym) * per_symbol >= bits);
  a_num_sym_least :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && result_data.supported |-> (int'(num_sym) - 1) * per_symbol < bits);

endmodule

bind dvr_hdr dvr_hdr_chk u_dvr_hdr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(bits_in.valid),
    .in_ready(bits_in.ready),
    .in_last(bits_in.last),
    .in_tag(bits_in.tag),
    .flush_valid(pkt.flush_valid),
    .flush_tag(pkt.flush_tag),
    .result_valid(result.valid),
    .result_data(result.data),
    .num_sym(num_sym),
    .num_ltf(num_ltf)
);
