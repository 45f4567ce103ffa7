// Viterbi decoder checks: handshakes, block framing, output space and order
module dvr_viterbi_chk
  import dvr_pkg::*;
#(
    parameter int OUT_DEPTH  = 16,
    parameter int FLUSH_BITS = 65,
    parameter int CREDIT_W   = 7
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  in_valid,
    input logic                                  in_ready,
    input logic signed [         1:0][LLR_W-1:0] in_llr,
    input logic                                  in_first,
    input logic                                  in_last,
    input logic        [   TAG_W-1:0]            in_tag,
    input logic                                  out_valid,
    input logic                                  out_ready,
    input logic                                  out_data,
    input logic                                  out_last,
    input logic        [   TAG_W-1:0]            out_tag,
    input logic                                  result_valid,
    input logic                                  fifo_wr_valid,
    input logic                                  fifo_wr_ready,
    input logic                                  flush_running,
    input logic                                  flush_idle,
    input logic        [CREDIT_W-1:0]            credit_used
);

  logic block_open;
  int   blocks_in;
  int   blocks_out;

  // Handshakes
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid);
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> $stable(
      {in_llr, in_first, in_last, in_tag}
  ));
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      {out_data, out_last, out_tag}
  ));

  // Framing: a step after a block's last one must open a new block
  always_ff @(posedge clk) begin
    if (!rst_n) block_open <= 1'b0;
    else if (in_valid && in_ready) block_open <= !in_last;
  end
  a_first_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_ready && !block_open |-> in_first);

  // Search results are never dropped, and never overtake a flush
  a_result_space :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> fifo_wr_ready);
  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n) flush_running |-> !result_valid);
  a_write_space :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_wr_valid |-> fifo_wr_ready);

  // Output space
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    credit_used <= CREDIT_W'(OUT_DEPTH + FLUSH_BITS));

  // One last output bit per block, and no flush without outstanding bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks_in  <= 0;
      blocks_out <= 0;
    end else begin
      blocks_in  <= blocks_in + int'(in_valid && in_ready && in_last);
      blocks_out <= blocks_out + int'(out_valid && out_ready && out_last);
    end
  end
  a_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) blocks_out <= blocks_in);
  a_flush_credit :
  assert property (@(posedge clk) disable iff (!rst_n) credit_used == '0 |-> flush_idle);

endmodule

bind dvr_viterbi dvr_viterbi_chk #(
    .OUT_DEPTH (OUT_DEPTH),
    .FLUSH_BITS(FLUSH_BITS),
    .CREDIT_W  (CREDIT_W)
) u_dvr_viterbi_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (trellis.valid),
    .in_ready     (trellis.ready),
    .in_llr       (trellis.llr),
    .in_first     (trellis.first),
    .in_last      (trellis.last),
    .in_tag       (trellis.tag),
    .out_valid    (bits.valid),
    .out_ready    (bits.ready),
    .out_data     (bits.data),
    .out_last     (bits.last),
    .out_tag      (bits.tag),
    .result_valid (result_valid),
    .fifo_wr_valid(fifo_wr_valid),
    .fifo_wr_ready(fifo_wr_ready),
    .flush_running(flush_state == FLUSH_RUN),
    .flush_idle   (flush_state == FLUSH_IDLE),
    .credit_used  (credit_used)
);
