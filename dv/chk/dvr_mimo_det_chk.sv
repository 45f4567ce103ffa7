// Detector checks: handshakes, row gate, reserved FIFO space
module dvr_mimo_det_chk
  import dvr_pkg::*;
#(
    parameter int ROW_ADDR_W = 8,
    parameter int FIFO_DEPTH = 48,
    parameter int CREDIT_W   = 6,
    parameter int OUT_W      = 64
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  y_valid,
    input logic                  y_ready,
    input logic                  rd_valid,
    input logic [ROW_ADDR_W-1:0] rd_addr,
    input logic [  ROW_ADDR_W:0] rows_written,
    input logic [  CREDIT_W-1:0] in_flight,
    input logic                  out_push,
    input logic                  fifo_in_ready,
    input logic                  out_valid,
    input logic                  out_ready,
    input logic [     OUT_W-1:0] out_data
);

  // Output handshake
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_data
  ));

  // A waiting input keeps its request up
  a_y_hold :
  assert property (@(posedge clk) disable iff (!rst_n) y_valid && !y_ready |=> y_valid);

  // Only rows that prep has written are read
  a_row_written :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> {1'b0, rd_addr} < rows_written);

  // Space was reserved for every row in flight
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(in_flight) <= FIFO_DEPTH);
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> fifo_in_ready);

endmodule

bind dvr_mimo_det dvr_mimo_det_chk #(
    .ROW_ADDR_W(ROW_ADDR_W),
    .FIFO_DEPTH(FIFO_DEPTH),
    .CREDIT_W  (CREDIT_W),
    .OUT_W     ($bits(out_t))
) u_dvr_mimo_det_chk (
    .clk(clk),
    .rst_n(rst_n),
    .y_valid(y_valid),
    .y_ready(y_ready),
    .rd_valid(coef.rd_valid),
    .rd_addr(coef.rd_addr),
    .rows_written(coef.rows_written),
    .in_flight(in_flight),
    .out_push(out_push),
    .fifo_in_ready(fifo_in_ready),
    .out_valid(soft_out.valid),
    .out_ready(soft_out.ready),
    .out_data(out_head)
);
