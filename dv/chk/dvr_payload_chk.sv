// Payload unit checks: word handshake and keep, done timing, column rate
module dvr_payload_chk
  import dvr_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   param_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only LENGTH and N_SYM are checked
    input pkt_param_t             param,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   last0_valid,
    input logic                   last0,
    input logic                   take,
    input logic                   final_take,
    input logic                   column_ready,
    input logic                   flush_active,
    input logic                   pack,
    input logic                   column_final,
    input logic                   word_full,
    input logic       [      5:0] ptr_next,
    input logic                   word_valid,
    input logic                   word_ready,
    input logic       [     31:0] word_data,
    input logic       [      3:0] word_keep,
    input logic                   word_last,
    input logic       [TAG_W-1:0] word_tag,
    input logic                   done_valid
);

  // Parameters as the unit needs them
  a_param_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    param_valid |-> param.length >= LENGTH_W'(LENGTH_MIN) && param.num_sym != '0);

  // Stream framing: last on the final column of stream 0
  a_last_final :
  assert property (@(posedge clk) disable iff (!rst_n) take && last0_valid |-> last0 == final_take);

  // One column per cycle whenever every stream has a bit and the host side moves
  a_column_rate :
  assert property (@(posedge clk) disable iff (!rst_n) column_ready && !flush_active |-> take);

  // The last byte never spills past a full word
  a_final_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack && column_final && word_full |-> ptr_next == 6'd32);

  // Word handshake and keep
  a_word_hold :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid && !word_ready |=> word_valid);
  a_word_stable :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid && !word_ready |=> $stable(
      {word_data, word_keep, word_last, word_tag}
  ));
  a_keep_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_valid |-> word_keep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_valid && !word_last |-> word_keep == 4'b1111);

  // Done follows the last word by one cycle
  a_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid == $past(
      word_valid && word_ready && word_last
  ));

endmodule

bind dvr_payload dvr_payload_chk u_dvr_payload_chk (
    .clk(clk),
    .rst_n(rst_n),
    .param_valid(pkt.param_valid),
    .param(pkt.param),
    .last0_valid(used[0]),
    .last0(bits_in[0].last),
    .take(take),
    .final_take(final_take),
    .column_ready(active && enable_pack && &(present | ~used)),
    .flush_active(pkt.flush_valid),
    .pack(pack),
    .column_final(column_final),
    .word_full(word_full),
    .ptr_next(ptr_next),
    .word_valid(words.valid),
    .word_ready(words.ready),
    .word_data(words.data),
    .word_keep(words.keep),
    .word_last(words.last),
    .word_tag(words.tag),
    .done_valid(done.valid)
);
