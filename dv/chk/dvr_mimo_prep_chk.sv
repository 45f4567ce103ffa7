// Prep checks: input spacing, wait FIFO room, coefficient writes, pass flags
module dvr_mimo_prep_chk
  import dvr_pkg::*;
#(
    parameter int NUM_STREAMS = MAX_STREAMS,
    parameter int ROW_ADDR_W  = 8,
    parameter int PASS_DEPTH  = 4,
    parameter int PASS_W      = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  take,
    input logic [  STREAM_W-1:0] nss_m1,
    input logic                  fifo_full,
    input logic                  wr_valid,
    input logic [ROW_ADDR_W-1:0] wr_addr,
    input logic                  wr_done,
    input logic                  pass_push,
    input logic [      PASS_W:0] pass_write,
    input logic [      PASS_W:0] pass_read
);

  // Cycles since the last accepted subcarrier and the spacing it asked for
  int since_take;
  int gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_take <= 1 << 20;
      gap <= 0;
    end else if (take) begin
      since_take <= 1;
      gap <= 2 * (int'(nss_m1) + 1);
    end else if (since_take < (1 << 20)) begin
      since_take <= since_take + 1;
    end
  end

  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> since_take >= gap);
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !fifo_full);
  a_nss :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> int'(nss_m1) < NUM_STREAMS);

  // Coefficient writes
  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> int'(wr_addr) < NUM_DATA_SC * NUM_STREAMS);
  a_done_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done && wr_valid |-> !$isunknown(
      wr_addr
  ));
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(wr_valid));

  // Every row belongs to a queued pass
  a_pass_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_push |-> (PASS_W + 1)'(pass_write - pass_read) < (PASS_W + 1)'(PASS_DEPTH));
  a_pass_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> pass_write != pass_read);

endmodule

bind dvr_mimo_prep dvr_mimo_prep_chk #(
    .NUM_STREAMS(NUM_STREAMS),
    .ROW_ADDR_W (ROW_ADDR_W),
    .PASS_DEPTH (PASS_DEPTH),
    .PASS_W     (PASS_W)
) u_dvr_mimo_prep_chk (
    .clk(clk),
    .rst_n(rst_n),
    .take(take),
    .nss_m1(chmat.nss_m1),
    .fifo_full(fifo_full),
    .wr_valid(coef.wr_valid),
    .wr_addr(coef.wr_addr),
    .wr_done(coef.wr_done),
    .pass_push(pass_push),
    .pass_write(pass_write),
    .pass_read(pass_read)
);
