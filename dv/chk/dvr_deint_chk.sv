// Deinterleaver checks: handshakes, symbol framing, buffer use, banks and output space
module dvr_deint_chk
  import dvr_pkg::*;
#(
    parameter int BUFFERS   = 3,
    parameter int OUT_DEPTH = 8,
    parameter int CREDIT_W  = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  flush_valid,
    input logic        [   TAG_W-1:0]            flush_tag,
    input logic                                  in_valid,
    input logic                                  in_ready,
    input logic signed [MAX_BPSC-1:0][LLR_W-1:0] in_data,
    input modulation_e                           in_modulation,
    input logic        [STREAM_W-1:0]            in_stream,
    input logic                                  in_last,
    input logic        [   TAG_W-1:0]            in_tag,
    input logic                                  out_valid,
    input logic                                  out_ready,
    input logic signed [         1:0][LLR_W-1:0] out_llr,
    input logic                                  out_first,
    input logic                                  out_last,
    input logic        [   TAG_W-1:0]            out_tag,
    input logic                                  write,
    input logic        [         5:0]            fill_sc,
    input logic                                  fill_full,
    input logic                                  issue,
    input logic                                  need_a,
    input logic                                  need_b,
    input logic                                  bank_a,
    input logic                                  bank_b,
    input logic        [CREDIT_W-1:0]            outstanding,
    input logic        [         1:0]            fill_index,
    input logic        [         1:0]            head_index,
    input logic                                  head_done,
    input logic                                  head_abort,
    input logic                                  head_first,
    input modulation_e                           head_modulation
);

  logic out_open;
  logic in_flushed;

  assign in_flushed = flush_valid && flush_tag == in_tag;

  // Handshakes, which a flush of the waiting subcarrier's tag may end
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready && !in_flushed |=> in_valid);
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready && !in_flushed |=> $stable(
      {in_data, in_modulation, in_stream, in_last, in_tag}
  ));
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      {out_llr, out_first, out_last, out_tag}
  ));

  // A symbol is exactly 48 subcarriers
  a_last_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    write |-> in_last == (fill_sc == 6'(NUM_DATA_SC - 1)));

  // Writes go to a free buffer, and the two reads of a step to different banks
  a_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> !fill_full);
  a_banks_differ :
  assert property (@(posedge clk) disable iff (!rst_n) issue && need_a && need_b |-> bank_a != bank_b);
  a_step_reads :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> need_a || need_b);

  // Output space
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= CREDIT_W'(OUT_DEPTH));

  // A step after a block's last one opens a new block
  always_ff @(posedge clk) begin
    if (!rst_n) out_open <= 1'b0;
    else if (out_valid && out_ready) out_open <= !out_last;
  end
  a_first_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_open |-> out_first);

  // Idle output cycles inside a block once its first symbol has been read, by
  // the block's modulation, printed at the end. At MCS 7 with four streams and
  // the short guard the decoder has no cycle to spare, so the top-level runs
  // must show none for 64-QAM there.
  logic        past_first;
  modulation_e block_modulation;
  int          blocks_seen = 0;
  int          idle_after_first [4] = '{default: 0};

  always_ff @(posedge clk) begin
    if (!rst_n || flush_valid || head_abort || (out_valid && out_ready && (out_first || out_last)))
      past_first <= 1'b0;
    else if (head_done && head_first) past_first <= 1'b1;
    if (head_done && head_first) block_modulation <= head_modulation;
    if (rst_n && out_valid && out_ready && out_last) blocks_seen <= blocks_seen + 1;
    if (rst_n && out_open && past_first && !out_valid) begin
      case (block_modulation)
        MOD_QPSK:  idle_after_first[1] <= idle_after_first[1] + 1;
        MOD_QAM16: idle_after_first[2] <= idle_after_first[2] + 1;
        MOD_QAM64: idle_after_first[3] <= idle_after_first[3] + 1;
        default:   idle_after_first[0] <= idle_after_first[0] + 1;
      endcase
    end
  end

  final
    $display(
        "%m: %0d blocks, idle output cycles after a block's first symbol: BPSK %0d, QPSK %0d, 16-QAM %0d, 64-QAM %0d",
        blocks_seen,
        idle_after_first[0],
        idle_after_first[1],
        idle_after_first[2],
        idle_after_first[3]
    );

  // No subcarrier is written into a buffer between the first and last read of its symbol
  logic [BUFFERS-1:0] reading;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading <= '0;
    end else begin
      if (issue) reading[head_index] <= 1'b1;
      if (head_done || head_abort) reading[head_index] <= 1'b0;
    end
  end

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> !reading[fill_index]);

endmodule

bind dvr_deint dvr_deint_chk #(
    .BUFFERS  (BUFFERS),
    .OUT_DEPTH(OUT_DEPTH),
    .CREDIT_W ($clog2(OUT_DEPTH + 1))
) u_dvr_deint_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush_valid    (pkt.flush_valid),
    .flush_tag      (pkt.flush_tag),
    .in_valid       (llr.valid),
    .in_ready       (llr.ready),
    .in_data        (llr.data),
    .in_modulation  (llr.modulation),
    .in_stream      (llr.stream),
    .in_last        (llr.last),
    .in_tag         (llr.tag),
    .out_valid      (trellis.valid),
    .out_ready      (trellis.ready),
    .out_llr        (trellis.llr),
    .out_first      (trellis.first),
    .out_last       (trellis.last),
    .out_tag        (trellis.tag),
    .write          (write),
    .fill_sc        (fill_sc),
    .fill_full      (buffer_full[fill_index]),
    .issue          (u_read.issue),
    .need_a         (u_read.need_a),
    .need_b         (u_read.need_b),
    .bank_a         (u_read.location_a.bank),
    .bank_b         (u_read.location_b.bank),
    .outstanding    (u_read.outstanding),
    .fill_index     (fill_index),
    .head_index     (head_index),
    .head_done      (head_done),
    .head_abort     (head_abort),
    .head_first     (buffer_info[head_index].first),
    .head_modulation(buffer_info[head_index].modulation)
);
