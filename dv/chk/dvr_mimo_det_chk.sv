// Detector checks: reader heads and reads, row gate, reserved FIFO space, flushes,
// subcarrier order and the shared cancellation scalers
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
    input logic                  flush_valid,
    input logic [     TAG_W-1:0] flush_tag,
    input logic                  y_valid,
    input logic                  y_ready,
    input logic [     TAG_W-1:0] y_tag,
    input logic                  y_legacy,
    input logic                  wr_legacy,
    input logic [     TAG_W-1:0] wr_tag,
    input logic                  rd_valid,
    input logic [ROW_ADDR_W-1:0] rd_addr,
    input logic [  ROW_ADDR_W:0] rows_written,
    input logic [  CREDIT_W-1:0] in_flight,
    input logic                  out_push,
    input logic                  fifo_in_ready,
    input logic                  out_valid,
    input logic                  out_ready,
    input logic [     TAG_W-1:0] out_tag,
    input logic [     OUT_W-1:0] out_data,
    input logic                  mean_valid,
    input logic [     TAG_W-1:0] mean_tag,
    input logic                  reading,
    input logic                  slot_live,
    input logic                  strobe_live,
    input logic                  head_match,
    input logic                  read_fire,
    input logic                  rsp_valid,
    input logic                  vec_in_ready,
    input logic [  SC_IDX_W-1:0] y_subcarrier,
    input logic                  row_valid,
    input logic [  STREAM_W-1:0] row_step,
    input logic                  spill
);

  logic take;
  logic out_flushed;
  logic y_flushed;

  assign take = y_valid && y_ready;
  assign out_flushed = flush_valid && flush_tag == out_tag;
  assign y_flushed = flush_valid && flush_tag == y_tag;

  // The head slot and the head strobe are the same symbol
  a_strobe_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    !reading && slot_live && strobe_live |-> head_match);

  // FD data two cycles after each read, with room in the vector FIFO
  a_response :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> ##2 rsp_valid);
  a_no_stray_response :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(read_fire, 2));
  a_vector_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> vec_in_ready);

  // A waiting vector stays unless its tag is flushed, which withdraws it at once
  a_y_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    y_valid && !y_ready && !y_flushed |=> y_valid || y_flushed);

  // No vector is taken in the cycle that flushes its tag
  a_take_live :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !y_flushed);

  // Rows of the vector's own packet and pass, and only rows that prep has written
  a_row_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> wr_legacy == y_legacy && wr_tag == y_tag);
  a_row_written :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> {1'b0, rd_addr} < rows_written);

  // Space was reserved for every row in flight
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(in_flight) <= FIFO_DEPTH);
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> fifo_in_ready);

  // Output handshake, which a flush of the waiting symbol's tag may end
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready && !out_flushed |=> out_valid || out_flushed);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready && !out_flushed |=> $stable(
      out_data
  ));

  // Subcarriers are taken in order from 0, which the ramp and row base
  // accumulators rely on
  logic [SC_IDX_W-1:0] last_subcarrier;
  logic [TAG_W-1:0] last_tag;

  always_ff @(posedge clk) begin
    if (take) begin
      last_subcarrier <= y_subcarrier;
      last_tag <= y_tag;
    end
  end

  a_subcarrier_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && y_subcarrier != '0 |-> y_subcarrier == last_subcarrier + 1'b1 && y_tag == last_tag);

  // The rows of a subcarrier come back to back, and a cycle with a left-over
  // cancellation term has no row that needs a scaler
  a_row_steps :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && row_step != '0 |-> $past(
      row_valid
  ) && $past(
      row_step
  ) == row_step - 1'b1);
  a_spill_alone :
  assert property (@(posedge clk) disable iff (!rst_n) spill && row_valid |-> row_step == '0);

  // Nothing of a flushed tag leaves until a vector of that tag is taken again
  logic [MAX_PACKETS-1:0] quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet <= '0;
    end else begin
      for (int t = 0; t < MAX_PACKETS; t++) begin
        if (flush_valid && flush_tag == TAG_W'(t)) quiet[t] <= 1'b1;
        else if (take && y_tag == TAG_W'(t)) quiet[t] <= 1'b0;
      end
    end
  end

  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !quiet[out_tag] && !out_flushed);
  a_flush_no_mean :
  assert property (@(posedge clk) disable iff (!rst_n) mean_valid |-> !quiet[mean_tag]);

endmodule

bind dvr_mimo_det dvr_mimo_det_chk #(
    .ROW_ADDR_W(ROW_ADDR_W),
    .FIFO_DEPTH(FIFO_DEPTH),
    .CREDIT_W  (CREDIT_W),
    .OUT_W     ($bits(out_t))
) u_dvr_mimo_det_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush_valid(pkt.flush_valid),
    .flush_tag(pkt.flush_tag),
    .y_valid(y_valid),
    .y_ready(y_ready),
    .y_tag(y_tag),
    .y_legacy(y_legacy),
    .wr_legacy(coef.wr_legacy),
    .wr_tag(coef.wr_tag),
    .rd_valid(coef.rd_valid),
    .rd_addr(coef.rd_addr),
    .rows_written(coef.rows_written),
    .in_flight(in_flight),
    .out_push(out_push),
    .fifo_in_ready(fifo_in_ready),
    .out_valid(soft_out.valid),
    .out_ready(soft_out.ready),
    .out_tag(soft_out.tag),
    .out_data(out_head),
    .mean_valid(sinr_mean_valid),
    .mean_tag(sinr_mean_tag),
    .reading(u_reader.reading),
    .slot_live(u_reader.slot_live),
    .strobe_live(u_reader.strobe_live),
    .head_match(u_reader.head_match),
    .read_fire(u_reader.read_fire),
    .rsp_valid(fd_rd.rsp_valid),
    .vec_in_ready(u_reader.vec_in_ready),
    .y_subcarrier(y_subcarrier),
    .row_valid(coef.rd_data_valid),
    .row_step(row_step),
    .spill(spill_valid)
);
