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
    input logic              coarse_valid,
    input logic              dc_restart,
    input logic              dc_settled
);

  localparam int GAP_LIMIT = 255;

  int set_gap;
  int sets_since_change;
  logic [GAIN_W-1:0] gain_seen;
  logic search_change;
  logic air_done_seen;
  logic mode_change_seen;
  int sets_since_restart;

  // Cycles between sets and sets since the last gain change
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_gap <= GAP_LIMIT;
      sets_since_change <= GAP_LIMIT;
      sets_since_restart <= GAP_LIMIT;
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
      if (dc_restart && enable && !on_air) sets_since_restart <= 0;
      else if (set_valid && sets_since_restart < GAP_LIMIT)
        sets_since_restart <= sets_since_restart + 1;
    end
  end

  // Changes from saturation steps, detections and the search timer, not from a
  // packet end or a mode change
  assign search_change = rf_gain != gain_seen && enable && !air_done_seen && !mode_change_seen;

  // No plateau is taken before the front end's DC estimates have settled
  settled_before_take :
  assert property (@(posedge clk) disable iff (!rst_n) held || det_valid |-> dc_settled);

  sample_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid && enable |-> set_gap >= CYCLES_PER_SAMPLE);

  gain_settles :
  assert property (@(posedge clk) disable iff (!rst_n) search_change |-> sets_since_change >= SETTLE_SAMPLES);

  restart_on_change :
  assert property (@(posedge clk) disable iff (!rst_n) enable && rf_gain != gain_seen |-> $past(
      restart
  ));

  // A DC relearn at the end of a hold off the air restarts the sums, so no set
  // with the estimate that it discards, nor one of the 16 after it, is decided on
  dc_restart_ignores :
  assert property (@(posedge clk) disable iff (!rst_n) tick |-> sets_since_restart >= SETTLE_SAMPLES);

  no_decision_in_restart :
  assert property (@(posedge clk) disable iff (!rst_n) restart |-> !tick || !held);

  // A packet that left the air at its end has no rest on air to cover
  no_tail_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      dvr_agc_det.done_close && dvr_agc_det.air_left && !dvr_agc_det.tail_active
      |=> !dvr_agc_det.tail_active);

  // Quiet air releases the DC hold only under a packet on air or the tail of
  // one with a locked level, and never across a take
  quiet_under_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(dvr_agc_det.air_quiet) |-> $past(dvr_agc_det.on_air || dvr_agc_det.tail_active && !dvr_agc_det.tail_unknown));

  quiet_cleared_at_take :
  assert property (@(posedge clk) disable iff (!rst_n) held |=> !dvr_agc_det.air_quiet);

  detection_or_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !(det_valid && lost_det));

  preempt_with_detection :
  assert property (@(posedge clk) disable iff (!rst_n) det_preempt |-> det_valid);

  lost_only_without_room :
  assert property (@(posedge clk) disable iff (!rst_n) held && !room |=> lost_det);

  coarse_on_air :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_valid |-> $past(on_air));

  // Re-arm after a close. We read the timeout, the correlator flags, the power
  // rise and the re-arm flag by name in the bound unit, so the port list stays
  // as it is. After air_done the detector is armed again within 2 us. After
  // acq_timeout it is armed at once if the correlation fell or the power rose
  // during the detection, and otherwise only after a set shows either, with no
  // detection and no lost one while it waits. A close from a taken decision up
  // to its det_valid, and air_done in the cycle after it, belong to the packet
  // that the detection replaces.
  localparam int REARM_CYCLES = 120;

  logic rearm_searching;
  logic rearm_taking;
  logic fall_or_rise;
  logic rearm_armed;
  logic pkt_on_air;
  logic latched;
  logic waiting;
  logic armed_model;
  int   rearm_wait;
  logic taken_1;
  logic det_valid_1;
  logic replaced;
  logic timeout_counts;
  logic done_counts;

  assign rearm_searching = dvr_agc_det.searching && !mode_change;
  assign rearm_taking = held && room;
  assign fall_or_rise = tick && ((dvr_agc_det.ready && !dvr_agc_det.above) || dvr_agc_det.rise_locked);
  assign rearm_armed = !on_air && !dvr_agc_det.wait_rearm;
  assign replaced = rearm_taking || taken_1 || det_valid;
  assign timeout_counts = dvr_agc_det.acq_timeout && pkt_on_air && !replaced;
  assign done_counts = air_done && pkt_on_air && !replaced && !det_valid_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_1 <= 1'b0;
      det_valid_1 <= 1'b0;
    end else begin
      taken_1 <= rearm_taking;
      det_valid_1 <= det_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !rearm_searching) begin
      pkt_on_air <= 1'b0;
      latched <= 1'b0;
      waiting <= 1'b0;
      armed_model <= 1'b1;
      rearm_wait <= 0;
    end else begin
      if (det_valid) pkt_on_air <= 1'b1;
      else if (dvr_agc_det.acq_timeout || (air_done && !det_valid_1)) pkt_on_air <= 1'b0;

      if (pkt_on_air && fall_or_rise) latched <= 1'b1;
      if (waiting && fall_or_rise) begin
        waiting <= 1'b0;
        armed_model <= 1'b1;
      end
      if (timeout_counts) begin
        waiting <= !latched && !fall_or_rise;
        armed_model <= latched;
      end
      if (done_counts) begin
        armed_model <= 1'b1;
        rearm_wait  <= 1;
      end else if (rearm_wait != 0 && !rearm_armed) begin
        rearm_wait <= rearm_wait + 1;
      end else begin
        rearm_wait <= 0;
      end
      if (rearm_taking) begin
        latched <= 1'b0;
        waiting <= 1'b0;
        armed_model <= 1'b0;
      end
    end
  end

  a_rearm_after_air_done :
  assert property (@(posedge clk) disable iff (!rst_n) rearm_wait < REARM_CYCLES)
  else $error("detector not armed within 2 us of air_done");

  a_rearm_rule :
  assert property (@(posedge clk) disable iff (!rst_n) rearm_searching && armed_model |-> rearm_armed)
  else $error("detector not armed after a close that allows it");

  a_no_detection_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) det_valid |-> !$past(waiting, 2))
  else $error("detection while waiting to re-arm after a timeout");

  a_no_lost_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) lost_det |-> !$past(waiting))
  else $error("lost detection while waiting to re-arm after a timeout");

  // The detector is on air while packet control is, and otherwise only with a
  // detection in flight, so a detection while a packet is on air preempts it
  a_on_air_with_packet :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_on_air |-> on_air)
  else $error("detector off the air while packet control has a packet on air");

  a_on_air_own :
  assert property (@(posedge clk) disable iff (!rst_n) on_air |-> pkt_on_air || $past(
      rearm_taking
  ) || $past(
      rearm_taking, 2
  ))
  else $error("detector on air without a packet on air or a detection in flight");

  // A plateau pending after a timeout is decided at the next set, which is
  // ready because the latch needs a ready set and nothing restarts the
  // correlator on air
  a_take_at_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tick && dvr_agc_det.pending_take |-> dvr_agc_det.ready)
  else $error("plateau pending after a timeout at a set that is not ready");

  a_preempt_on_air :
  assert property (@(posedge clk) disable iff (!rst_n) det_valid && pkt_on_air |-> det_preempt)
  else $error("detection without preempt while a packet is on air");

  // The loss monitor starts at the packet's own fine boundary. A boundary with
  // a detection in flight belongs to the packet that the detection replaces.
  logic own_boundary;

  always_ff @(posedge clk) begin
    if (!rst_n || !rearm_searching || rearm_taking) own_boundary <= 1'b0;
    else if (dvr_agc_det.boundary_valid && on_air && !taken_1 && !det_valid) own_boundary <= 1'b1;
  end

  a_loss_own_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) dvr_agc_det.loss_armed |-> own_boundary)
  else $error("loss monitor started before the packet's own fine boundary");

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
    .coarse_valid(coarse_valid),
    .dc_restart  (dc_restart),
    .dc_settled  (raw_in.dc_settled)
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
