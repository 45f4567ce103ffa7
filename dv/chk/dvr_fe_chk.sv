// Front-end checks: output spacing, repeats, slip handshake and counter strobes
module dvr_fe_chk
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  restart,
    input logic                  cfg_narrow,
    input logic [NUM_CHAINS-1:0] cfg_chain_mask,
    input logic                  set_valid,
    input logic                  raw_valid,
    input logic                  rot_valid,
    input logic                  slip_repeat,
    input logic                  slip_valid,
    input logic                  slip_ack,
    input logic [NUM_CHAINS-1:0] sat_inc,
    input logic                  drop_inc,
    input logic                  dc_rewind,
    input logic                  dc_relearn,
    input logic                  dc_raise,
    input logic                  dc_settled
);

  localparam int GAP_LIMIT = 255;

  int raw_gap;
  int rot_gap;
  int spacing;

  // Cycles since the last output, saturating
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      raw_gap <= GAP_LIMIT;
      rot_gap <= GAP_LIMIT;
    end else begin
      raw_gap <= raw_valid ? 1 : (raw_gap < GAP_LIMIT ? raw_gap + 1 : raw_gap);
      rot_gap <= rot_valid && !slip_repeat ? 1 : (rot_gap < GAP_LIMIT ? rot_gap + 1 : rot_gap);
    end
  end

  assign spacing = cfg_narrow ? 2 * CYCLES_PER_SAMPLE : CYCLES_PER_SAMPLE;

  // Output spacing
  a_raw_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || restart) raw_valid |-> raw_gap >= spacing);
  a_rot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    rot_valid && !slip_repeat |-> rot_gap >= spacing);

  // Repeats follow their set directly
  a_repeat_follows :
  assert property (@(posedge clk) disable iff (!rst_n) slip_repeat |-> rot_valid && rot_gap == 1);

  // Slip handshake
  a_ack_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) slip_ack |-> slip_valid);
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
    slip_valid && !slip_ack |=> slip_valid);

  // Counter strobes
  a_sat_after_set :
  assert property (@(posedge clk) disable iff (!rst_n) |sat_inc |-> $past(set_valid));
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain
    a_sat_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) sat_inc[c] |-> $past(cfg_chain_mask[c]));
  end
  a_drop_near_set :
  assert property (@(posedge clk) disable iff (!rst_n || restart) drop_inc |-> set_valid || $past(
      set_valid
  ));

  // Rewinds come from detections, which wait for the estimates to settle
  a_rewind_settled :
  assert property (@(posedge clk) disable iff (!rst_n) dc_rewind |-> dc_settled);

  // A raise marks a relearn
  a_raise_relearn :
  assert property (@(posedge clk) disable iff (!rst_n) dc_raise |-> dc_relearn);

  // Known control outputs
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {raw_valid, rot_valid, slip_ack, sat_inc, drop_inc}
  ));

endmodule

bind dvr_fe dvr_fe_chk #(
    .NUM_CHAINS(NUM_CHAINS)
) u_dvr_fe_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .restart       (restart),
    .cfg_narrow    (cfg_narrow),
    .cfg_chain_mask(cfg_chain_mask),
    .set_valid     (set_valid),
    .raw_valid     (raw_out.valid),
    .rot_valid     (rot_out.valid),
    .slip_repeat   (slip_repeat),
    .slip_valid    (slip_valid),
    .slip_ack      (slip_ack),
    .sat_inc       (sat_inc),
    .drop_inc      (drop_inc),
    .dc_rewind     (dc_rewind),
    .dc_relearn    (dc_relearn),
    .dc_raise      (dc_raise),
    .dc_settled    (raw_out.dc_settled)
);

// Derotation schedule: a set and its cosine and sine hold still while the
// later members of every group use the shared multipliers
module dvr_fe_rotate_chk
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int GROUP = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         clear,
    input logic                         in_valid,
    input sample_t     [NUM_CHAINS-1:0] in_data,
    input logic signed [          15:0] cosine,
    input logic signed [          15:0] sine,
    input logic        [     GROUP-1:1] member_next,
    input logic                         out_valid
);

  a_no_set_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n || clear) |member_next |-> !in_valid);
  a_operands_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear) |member_next |-> $stable(
      in_data
  ) && $stable(
      cosine
  ) && $stable(
      sine
  ));
  a_member_follows_set :
  assert property (@(posedge clk) disable iff (!rst_n || clear) member_next[1] |-> $past(in_valid));
  a_out_after_set :
  assert property (@(posedge clk) disable iff (!rst_n || clear) out_valid |-> $past(
      in_valid, GROUP + 2
  ));

endmodule

bind dvr_fe_rotate dvr_fe_rotate_chk #(
    .NUM_CHAINS(NUM_CHAINS),
    .GROUP     (GROUP)
) u_dvr_fe_rotate_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .in_valid   (in_valid),
    .in_data    (in_data),
    .cosine     (cosine),
    .sine       (sine),
    .member_next(member_next),
    .out_valid  (out_valid)
);

// Starts of a DC estimate: once a clear or relearn has started it afresh, no
// rewind returns it to a snapshot until its fast start is done, and both
// snapshots then take the estimate
module dvr_fe_dc_chk
  import dvr_pkg::*;
#(
    parameter int DC_SHIFT = 7,
    parameter int ACC_W = 24
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    restart,
    input logic                    relearn,
    input logic                    rewind,
    input logic                    update,
    input logic signed [ACC_W-1:0] acc_re,
    input logic signed [ACC_W-1:0] acc_im,
    input logic signed [ACC_W-1:0] newer_re,
    input logic signed [ACC_W-1:0] older_re
);

  localparam int LEARN_DONE = 1 << (DC_SHIFT - 1);

  int learned;
  int learned_before;

  // Unheld sets since the last clear or relearn, saturating
  always_ff @(posedge clk) begin
    learned_before <= learned;
    if (!rst_n || restart || relearn) learned <= 0;
    else if (update && learned < LEARN_DONE) learned <= learned + 1;
  end

  wire starting = learned < LEARN_DONE || learned_before < LEARN_DONE;

  a_no_rewind_in_start :
  assert property (@(posedge clk) disable iff (!rst_n) rewind && (starting || relearn) && !restart
      |=> acc_re == $past(acc_re) && acc_im == $past(acc_im) || $past(update));

  a_snapshots_at_start_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      learned == LEARN_DONE && learned_before < LEARN_DONE && !relearn && !restart
      |=> newer_re == $past(acc_re) && older_re == $past(acc_re));

endmodule

bind dvr_fe_dc dvr_fe_dc_chk #(
    .DC_SHIFT(DC_SHIFT),
    .ACC_W   (ACC_W)
) u_dvr_fe_dc_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .restart (restart),
    .relearn (relearn),
    .rewind  (rewind),
    .update  (update),
    .acc_re  (acc_re),
    .acc_im  (acc_im),
    .newer_re(newer_re),
    .older_re(older_re)
);
