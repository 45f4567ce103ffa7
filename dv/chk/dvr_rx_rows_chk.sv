// The detector takes a vector only while the coefficient store holds a pass
// that prep began after the last T1 of the store's tag. Prep has no flush
// input, so stale rows of a closed packet whose tag comes back are kept out by
// the chest's timing alone (dvr_mimo_prep page, Flushes).
module dvr_rx_rows_chk
  import dvr_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             announce,
    input sym_kind_e        announce_kind,
    input logic [TAG_W-1:0] announce_tag,
    input logic             wr_valid,
    input logic             wr_first,
    input logic [TAG_W-1:0] wr_tag,
    input logic             take
);

  logic first_written;
  logic current;
  int   takes_checked = 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_written <= 1'b0;
      current <= 1'b0;
    end else begin
      first_written <= wr_valid && wr_first;
      if (first_written) current <= 1'b1;
      else if (announce && announce_kind == SYM_T1 && announce_tag == wr_tag) current <= 1'b0;
    end
  end

  a_rows_current :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> current);

  always @(posedge clk) if (rst_n && take) takes_checked++;
  final $display("%m: %0d takes on rows of the current packet", takes_checked);

endmodule

bind dvr_rx dvr_rx_rows_chk rows_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .announce     (slot_done.valid),
    .announce_kind(u_mimo_det.u_reader.announced.kind),
    .announce_tag (u_mimo_det.u_reader.announced.tag),
    .wr_valid     (coef.wr_valid),
    .wr_first     (coef.wr_first),
    .wr_tag       (coef.wr_tag),
    .take         (u_mimo_det.take)
);
