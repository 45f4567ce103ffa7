// Bound checker for dvr_regs
module dvr_regs_chk (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 psel,
    input logic                 penable,
    input logic                 pwrite,
    input logic          [11:0] paddr,
    input logic          [31:0] pwdata,
    input logic          [ 3:0] pstrb,
    input logic          [ 2:0] pprot,
    input logic          [31:0] prdata,
    input logic                 pready,
    input logic                 pslverr,
    input logic          [ 7:0] irq_status,
    input logic          [ 7:0] irq_enable,
    input logic                 restart,
    input logic                 irq,
    input dvr_pkg::cfg_t        cfg,
    input dvr_pkg::cfg_t        snapshot,
    input logic                 detect
);

  logic reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  wire access = psel && penable;

  // Requester: setup then access, request held through the access phase
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $past(
      psel && (!penable || !pready)
  ));
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && (!penable || !pready) |=> $stable(
      {pwrite, paddr, pwdata, pstrb, pprot}
  ));
  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready |=> !penable);

  // Completer response
  a_ready_known :
  assert property (@(posedge clk) !$isunknown(pready));
  a_ready_is_reset :
  assert property (@(posedge clk) pready == rst_n);
  a_error_known :
  assert property (@(posedge clk) reset_seen |-> !$isunknown(pslverr));
  a_error_in_access :
  assert property (@(posedge clk) reset_seen && !(rst_n && access) |-> !pslverr);
  a_data_in_read :
  assert property (@(posedge clk) reset_seen && !(rst_n && access && !pwrite) |-> prdata == '0);
  a_read_data_known :
  assert property (@(posedge clk) reset_seen && rst_n && access && !pwrite |-> !$isunknown(prdata));
  a_failed_read_zero :
  assert property (@(posedge clk) reset_seen && pslverr |-> prdata == '0);

  // Interrupt level and restart pulse
  a_irq_level :
  assert property (@(posedge clk) reset_seen |-> irq == |(irq_status & irq_enable));
  a_irq_known :
  assert property (@(posedge clk) reset_seen |-> !$isunknown({irq, irq_status, irq_enable}));
  a_restart_single :
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> !restart);
  a_restart_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) restart |-> $past(access && pwrite));

  // Configuration written only by an access, snapshot loaded only at detection
  a_cfg_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(access && pwrite) |=> $stable(cfg));
  a_snapshot_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !detect |=> $stable(snapshot));
  a_snapshot_load :
  assert property (@(posedge clk) disable iff (!rst_n) detect |=> snapshot == $past(cfg));

  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) access && pslverr);
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);
  c_restart :
  cover property (@(posedge clk) disable iff (!rst_n) restart);

endmodule

bind dvr_regs dvr_regs_chk u_regs_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .paddr     (paddr),
    .pwdata    (pwdata),
    .pstrb     (pstrb),
    .pprot     (pprot),
    .prdata    (prdata),
    .pready    (pready),
    .pslverr   (pslverr),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .restart   (restart),
    .irq       (irq),
    .cfg       (cfg),
    .snapshot  (snapshot),
    .detect    (stat.detect)
);
