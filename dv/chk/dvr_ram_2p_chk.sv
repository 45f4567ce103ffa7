// Bound checker for dvr_ram_2p
module dvr_ram_2p_chk #(
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  // Enables known, addresses known and in range
  a_enables_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wr_en, rd_en}));
  a_wr_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !$isunknown(wr_addr));
  a_rd_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> !$isunknown(rd_addr));
  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> 32'(wr_addr) < DEPTH);
  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> 32'(rd_addr) < DEPTH);

  c_same_address :
  cover property (@(posedge clk) disable iff (!rst_n) wr_en && rd_en && wr_addr == rd_addr);

endmodule

bind dvr_ram_2p dvr_ram_2p_chk #(
    .DEPTH(DEPTH)
) u_ram_2p_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
