// AGC and detection checks: set spacing, gain change spacing, event exclusivity
module dvr_agc_det_chk
  import dvr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              enable,
    input logic              set_valid,
    input logic              tick,
    input logic              restart,
    input logic              held,
    input logic              room,
    input logic              on_air,
    input logic              air_done,
    input logic              mode_change,
    input logic [GAIN_W-1:0] rf_gain,
    input logic              det_valid,
    input logic              det_preempt,
    input logic              lost_det,
    input logic              coarse_valid
);

  localparam int GAP_LIMIT = 255;

  int set_gap;
  int sets_since_change;
  logic [GAIN_W-1:0] gain_seen;
  logic search_change;
  logic air_done_seen;
  logic mode_change_seen;

  // Cycles between sets and sets since the last gain change
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_gap <= GAP_LIMIT;
      sets_since_change <= GAP_LIMIT;
      gain_seen <= rf_gain;
      air_done_seen <= 1'b0;
      mode_change_seen <= 1'b0;
    end else begin
      air_done_seen <= air_done;
      mode_change_seen <= mode_change;
      set_gap <= set_valid ? 1 : (set_gap < GAP_LIMIT ? set_gap + 1 : set_gap);
      gain_seen <= rf_gain;
      if (rf_gain != gain_seen) sets_since_change <= 0;
      else if (set_valid && sets_since_change < GAP_LIMIT)
        sets_since_change <= sets_since_change + 1;
    end
  end

  // Changes from saturation steps, detections and the search timer, not from a
  // packet end or a mode change
  assign search_change = rf_gain != gain_seen && enable && !air_done_seen && !mode_change_seen;

  sample_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid && enable |-> set_gap >= CYCLES_PER_SAMPLE);

  gain_settles :
  assert property (@(posedge clk) disable iff (!rst_n) search_change |-> sets_since_change >= SETTLE_SAMPLES);

  restart_on_change :
  assert property (@(posedge clk) disable iff (!rst_n) enable && rf_gain != gain_seen |-> $past(
      restart
  ));

  no_decision_in_restart :
  assert property (@(posedge clk) disable iff (!rst_n) restart |-> !tick || !held);

  detection_or_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !(det_valid && lost_det));

  preempt_with_detection :
  assert property (@(posedge clk) disable iff (!rst_n) det_preempt |-> det_valid);

  lost_only_without_room :
  assert property (@(posedge clk) disable iff (!rst_n) held && !room |=> lost_det);

  coarse_on_air :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_valid |-> $past(on_air));

endmodule

bind dvr_agc_det dvr_agc_det_chk u_dvr_agc_det_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .enable      (cfg.enable),
    .set_valid   (raw_in.valid),
    .tick        (tick),
    .restart     (restart),
    .held        (held),
    .room        (room),
    .on_air      (on_air),
    .air_done    (air_done),
    .mode_change (mode_change),
    .rf_gain     (rf_gain),
    .det_valid   (det_valid),
    .det_preempt (det_preempt),
    .lost_det    (lost_det),
    .coarse_valid(coarse_valid)
);

// Shared product and squarer schedule of the correlator: the stages that use
// one multiplier never overlap, and the operands of a later stage are still
// those of its own set
module dvr_agc_det_corr_chk
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int CNORM_W = 18,
    parameter int LIMIT_W = 24
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         restart,
    input logic        [          11:0] stage_valid,
    input sample_t     [NUM_CHAINS-1:0] sample0,
    input sample_t     [NUM_CHAINS-1:0] delayed1,
    input logic signed [   CNORM_W-1:0] norm_re5,
    input logic signed [   CNORM_W-1:0] norm_im5,
    input logic        [   LIMIT_W-1:0] limit6
);

  product_stages_apart :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(stage_valid[1:0]));

  square_stages_apart :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(stage_valid[9:7]));

  product_operands_held :
  assert property (@(posedge clk) disable iff (!rst_n || restart) stage_valid[1] |-> $stable(
      sample0
  ) && $stable(
      delayed1
  ));

  square_operands_held :
  assert property (@(posedge clk) disable iff (!rst_n || restart) stage_valid[8] |-> $stable(
      norm_re5
  ) && $stable(
      norm_im5
  ));

  limit_held :
  assert property (@(posedge clk) disable iff (!rst_n || restart) stage_valid[9] |-> $stable(
      limit6
  ) && $stable(
      norm_im5
  ));

endmodule

bind dvr_agc_det_corr dvr_agc_det_corr_chk #(
    .NUM_CHAINS(NUM_CHAINS),
    .CNORM_W   (CNORM_W),
    .LIMIT_W   (NORM_W + 8)
) u_dvr_agc_det_corr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .restart    (restart),
    .stage_valid(stage_valid),
    .sample0    (sample0),
    .delayed1   (delayed1),
    .norm_re5   (norm_re5),
    .norm_im5   (norm_im5),
    .limit6     (limit6)
);
