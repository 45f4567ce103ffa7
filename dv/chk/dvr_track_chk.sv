// Bound checker for dvr_track
module dvr_track_chk
  import dvr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [1:0] state,
    input logic [2:0] read_count,
    input logic [2:0] response_count,

    input logic req_valid,
    input logic req_ready,
    input logic [BIN_IDX_W-1:0] req_bin,
    input logic req_release,
    input logic rsp_valid,

    input logic corr_valid,
    input logic slip_valid,
    input logic signed [SLIP_W-1:0] requested,
    input logic signed [SLIP_W-1:0] job_slips,
    input logic nco_enable,
    input logic signed [FREQ_W-1:0] nco_correction,

    input logic [3:0] meas_mult_users,
    input logic [3:0] loop_mult_users,
    input logic meas_recip_request,
    input logic step_recip_request
);

  localparam logic [1:0] JOB_IDLE = 2'd0;
  localparam logic [1:0] JOB_RUN = 2'd1;
  localparam logic [1:0] JOB_UPDATE = 2'd3;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Pilot reads
  a_read_in_run :
  assert property (req_valid |-> state == JOB_RUN);
  a_pilot_bin :
  assert property (req_valid |-> req_bin inside {6'd43, 6'd57, 6'd7, 6'd21});
  a_release_last :
  assert property (req_valid |-> req_release == (req_bin == 6'd21));
  a_four_reads :
  assert property (req_valid && req_ready |-> read_count < 3'd4);
  a_responses_follow :
  assert property (response_count <= read_count || state == JOB_IDLE);
  a_response_expected :
  assert property (rsp_valid |-> state != JOB_IDLE);

  // Shared multiplier and reciprocal, one user a cycle by schedule
  a_mult_one_user :
  assert property ($onehot0({meas_mult_users, loop_mult_users}));
  a_recip_one_user :
  assert property (!(meas_recip_request && step_recip_request));

  // Outputs
  a_corr_pulse :
  assert property (corr_valid |=> !corr_valid);
  a_slip_pulse :
  assert property (slip_valid |=> !slip_valid);
  a_one_slip_ahead :
  assert property (state == JOB_UPDATE |-> requested - job_slips <= 1 &&
                   requested - job_slips >= -1);
  a_nco_quiet :
  assert property (!nco_enable |=> nco_correction == '0);

endmodule

bind dvr_track dvr_track_chk u_dvr_track_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state(state),
    .read_count(read_count),
    .response_count(response_count),
    .req_valid(fd_rd.req_valid),
    .req_ready(fd_rd.req_ready),
    .req_bin(fd_rd.req_bin),
    .req_release(fd_rd.req_release),
    .rsp_valid(fd_rd.rsp_valid),
    .corr_valid(corr_valid),
    .slip_valid(slip_request.valid),
    .requested(requested),
    .job_slips(job.slips),
    .nco_enable(nco_enable),
    .nco_correction(nco_correction),
    .meas_mult_users(meas_mult_users),
    .loop_mult_users(loop_mult_users),
    .meas_recip_request(meas_recip_request),
    .step_recip_request(predict_step == 3'd3)
);
