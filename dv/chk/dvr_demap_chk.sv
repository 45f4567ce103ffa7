// Demapper checks: handshakes, LLR range, unused elements and occupancy
module dvr_demap_chk
  import dvr_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  in_valid,
    input logic                                  in_ready,
    input modulation_e                           in_modulation,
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

  // Handshakes
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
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

  // Pipeline occupancy
  int occupancy;
  always_ff @(posedge clk) begin
    if (!rst_n) occupancy <= 0;
    else occupancy <= occupancy + int'(in_valid && in_ready) - int'(out_valid && out_ready);
  end
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy >= 0 && occupancy <= DEPTH);

endmodule

bind dvr_demap dvr_demap_chk u_dvr_demap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(soft_in.valid),
    .in_ready(soft_in.ready),
    .in_modulation(soft_in.modulation),
    .out_valid(llr_out.valid),
    .out_ready(llr_out.ready),
    .out_data(llr_out.data),
    .out_modulation(llr_out.modulation),
    .out_stream(llr_out.stream),
    .out_last(llr_out.last),
    .out_tag(llr_out.tag)
);
