// Bound checker for dvr_fifo
module dvr_fifo_chk #(
    parameter  int WIDTH   = 16,
    parameter  int DEPTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic               full,
    input logic               empty,
    input logic [COUNT_W-1:0] count
);

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_model;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Occupancy model
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      count_model <= '0;
    end else begin
      count_model <= count_model + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Flags and count
  a_count_model :
  assert property (@(posedge clk) disable iff (!rst_n) count == count_model);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));
  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count == COUNT_W'(DEPTH)));
  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0));

  // No push when full, no pop when empty
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> !in_ready);
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> !out_valid);
  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) !full |-> in_ready);

  // Output holds until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ));

  // Flush empties the FIFO
  a_flush_empty :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> empty && !out_valid);

  // No unknown control
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, out_ready, flush, in_ready, out_valid}
  ));
  a_known_data :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data));

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) full && in_valid);
  c_flush_busy :
  cover property (@(posedge clk) disable iff (!rst_n) flush && !empty);
  c_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

endmodule

bind dvr_fifo dvr_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .full     (full),
    .empty    (empty),
    .count    (count)
);
