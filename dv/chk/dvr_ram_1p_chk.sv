// Bound checker for dvr_ram_1p
module dvr_ram_1p_chk #(
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  // Controls known, address known and in range
  a_enable_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(en));
  a_access_known :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown({we, addr}));
  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> 32'(addr) < DEPTH);

endmodule

bind dvr_ram_1p dvr_ram_1p_chk #(
    .DEPTH(DEPTH)
) u_ram_1p_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (en),
    .we   (we),
    .addr (addr)
);
