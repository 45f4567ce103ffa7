// Demapper checks: handshakes, LLR range, unused elements, occupancy and flushes
module dvr_demap_chk
  import dvr_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  flush_valid,
    input logic        [   TAG_W-1:0]            flush_tag,
    input logic                                  in_valid,
    input logic                                  in_ready,
    input modulation_e                           in_modulation,
    input logic        [   TAG_W-1:0]            in_tag,
    input logic                                  out_valid,
    input logic                                  out_ready,
    input logic signed [MAX_BPSC-1:0][LLR_W-1:0] out_data,
    input modulation_e                           out_modulation,
    input logic        [STREAM_W-1:0]            out_stream,
    input logic                                  out_last,
    input logic        [   TAG_W-1:0]            out_tag
);

  localparam int DEPTH = 4;

  function automatic int bits_of(modulation_e modulation);
    return int'(modulation);
  endfunction

  logic out_flushed;

  assign out_flushed = flush_valid && flush_tag == out_tag;

  // Handshakes, which a flush of the waiting entry's tag may end
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready && !out_flushed |=> out_valid);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready && !out_flushed |=> $stable(
      {out_data, out_modulation, out_stream, out_last, out_tag}
  ));
  a_in_modulation :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> in_modulation inside {MOD_BPSK, MOD_QPSK, MOD_QAM16, MOD_QAM64});

  // LLR range and unused elements
  for (genvar k = 0; k < MAX_BPSC; k++) begin : g_element
    a_range :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $signed(out_data[k]) >= -15);
    a_unused_zero :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid && k >= bits_of(
        out_modulation
    ) |-> out_data[k] == '0);
  end

  // Subcarriers inside by tag. A flush empties its tag, and every output must
  // be one of them, so nothing of a flushed tag leaves after the flush cycle.
  int held[MAX_PACKETS];
  int occupancy;

  always_ff @(posedge clk) begin
    for (int t = 0; t < MAX_PACKETS; t++) begin
      if (!rst_n || (flush_valid && flush_tag == TAG_W'(t))) held[t] <= 0;
      else
        held[t] <= held[t] + int'(in_valid && in_ready && in_tag == TAG_W'(t)) -
            int'(out_valid && out_ready && out_tag == TAG_W'(t));
    end
  end

  always_comb begin
    occupancy = 0;
    for (int t = 0; t < MAX_PACKETS; t++) occupancy += held[t];
  end

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy >= 0 && occupancy <= DEPTH);
  a_flush_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> held[out_tag] > 0);

endmodule

bind dvr_demap dvr_demap_chk u_dvr_demap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush_valid(pkt.flush_valid),
    .flush_tag(pkt.flush_tag),
    .in_valid(soft_in.valid),
    .in_ready(soft_in.ready),
    .in_modulation(soft_in.modulation),
    .in_tag(soft_in.tag),
    .out_valid(llr_out.valid),
    .out_ready(llr_out.ready),
    .out_data(llr_out.data),
    .out_modulation(llr_out.modulation),
    .out_stream(llr_out.stream),
    .out_last(llr_out.last),
    .out_tag(llr_out.tag)
);
