// Bound checker for dvr_chest
module dvr_chest_chk
  import dvr_pkg::*;
#(
    parameter int CREDIT_W = 3,
    parameter int OUT_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                 chmat_valid,
    input logic                 chmat_ready,
    input logic                 chmat_pilot,
    input logic                 chmat_last,
    input logic                 chmat_legacy,
    input logic [SC_IDX_W-1:0]  chmat_subcarrier,
    input logic [TAG_W-1:0]     chmat_tag,
    input logic [STREAM_W-1:0]  chmat_nss_m1,
    input logic [NOISE_W-1:0]   chmat_noise_var,

    input logic                 req_valid,
    input logic                 req_ready,
    input logic [2:0]           req_slot,
    input logic [BIN_IDX_W-1:0] req_bin,
    input logic                 req_release,
    input logic                 req_priority,
    input logic                 rsp_valid,
    input logic                 context_fetch,

    input logic                 queue_push,
    input logic                 queue_in_ready,
    input logic                 queue_empty,
    input logic [CREDIT_W-1:0]  queue_count,
    input logic [CREDIT_W-1:0]  credits,
    input logic                 abort,
    input logic                 noise_valid,

    input logic                 plan_fire,
    input logic                 plan_ready,
    input logic                 smooth_last_read,
    input logic                 landing,
    input logic                 raw_go,
    input logic                 raw_active,
    input logic                 mean_active,
    input logic                 mean_last,
    input logic                 mean_rotate,
    input logic                 mean_overwrite,
    input logic                 sum_unlanded,
    input logic                 mean_write,
    input logic                 beat_waiting,

    input logic                 power_phase,
    input logic                 rotate_use,
    input logic                 noise_busy,
    input logic [1:0]           power_chain_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic out_fire;
  assign out_fire = chmat_valid && chmat_ready;

  // Handshake rules on both sides. A flush of the chest's tag withholds a
  // waiting beat in the flush cycle itself, while a waiting read stays up
  // until the chest is back in idle a cycle later.
  a_chmat_hold :
  assert property (chmat_valid && !chmat_ready && !abort |=> abort || chmat_valid &&
                   $stable({chmat_pilot, chmat_last, chmat_legacy, chmat_subcarrier, chmat_tag,
                            chmat_nss_m1, chmat_noise_var}));
  a_request_hold :
  assert property (req_valid && !req_ready && !abort |=>
                   req_valid && $stable({req_slot, req_bin, req_release}));

  // Only the planned last read of a smoothing step asks for priority
  a_priority_planned :
  assert property (req_priority |-> req_valid && smooth_last_read && plan_ready);

  // Responses line up with the requests we made
  a_response_aligned :
  assert property (context_fetch |-> rsp_valid);

  // The queue never overflows and credits stay in range
  a_queue_room :
  assert property (queue_push |-> queue_in_ready);
  a_credit_range :
  assert property (credits <= CREDIT_W'(OUT_DEPTH));
  a_queue_depth :
  assert property (int'(queue_count) + int'(credits) <= OUT_DEPTH);

  // The noise variance only changes while no beat is waiting to use it
  a_noise_settled :
  assert property (noise_valid |-> queue_empty);

  // Every smoothing step lands three cycles after its last read was planned.
  // A flush in the plan cycle or in the two after it clears the read context
  // or acc_ready, so that step never lands.
  a_landing :
  assert property (plan_fire && !abort ##1 !abort ##1 !abort |=> landing);
  a_landing_planned :
  assert property (landing |-> $past(plan_fire, 3));

  // The rotators take one row per cycle, and a landing never overwrites the
  // raw hold or the window while an earlier step still reads them
  a_rotator_single :
  assert property (!(raw_go && mean_rotate));
  a_raw_drained :
  assert property (landing |-> !raw_active);
  a_window_read :
  assert property (landing && mean_active |-> mean_last);
  a_mean_row_free :
  assert property (!mean_overwrite);
  // A mean row is summed in the cycle its raw row lands from the rotators,
  // and a beat's rows are all out of the rotators before the next beat's
  // first mean row is written
  a_sum_landing :
  assert property (!sum_unlanded);
  a_beat_apart :
  assert property (!(mean_write && beat_waiting));

  // The power lanes are free whenever the noise block borrows one
  a_lane_free :
  assert property (!(power_phase && noise_busy));
  a_lanes_single :
  assert property (!(rotate_use && (power_phase || noise_busy)));
  a_chain_sums_apart :
  assert property (power_chain_valid != 2'b11);

  // Pilots 0 to 3, then data 0 to 47, one step at a time
  logic [SC_IDX_W-1:0] expect_subcarrier;
  logic expect_pilot;
  logic [STREAM_W-1:0] pass_nss;
  int since_data;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      expect_subcarrier <= '0;
      expect_pilot <= 1'b1;
    end else if (out_fire) begin
      if (chmat_last) begin
        expect_subcarrier <= '0;
        expect_pilot <= 1'b1;
      end else if (chmat_pilot && chmat_subcarrier == SC_IDX_W'(NUM_PILOT_SC - 1)) begin
        expect_subcarrier <= '0;
        expect_pilot <= 1'b0;
      end else begin
        expect_subcarrier <= chmat_subcarrier + 1'b1;
      end
    end
  end

  a_order :
  assert property (out_fire |-> chmat_pilot == expect_pilot && chmat_subcarrier == expect_subcarrier);
  a_last :
  assert property (out_fire |-> chmat_last == (!chmat_pilot &&
                                               chmat_subcarrier == SC_IDX_W'(NUM_DATA_SC - 1)));

  // Data subcarriers leave at most one per 2 x N_ss cycles
  always_ff @(posedge clk) begin
    if (!rst_n) since_data <= 1 << 20;
    else if (out_fire && !chmat_pilot) since_data <= 1;
    else if (since_data < (1 << 20)) since_data <= since_data + 1;
  end

  always_ff @(posedge clk) begin
    if (out_fire && !chmat_pilot) pass_nss <= chmat_nss_m1;
  end

  a_cadence :
  assert property (out_fire && !chmat_pilot && chmat_subcarrier != '0 |->
                   since_data >= 2 * (int'(pass_nss) + 1));

endmodule

bind dvr_chest dvr_chest_chk #(
    .CREDIT_W (CREDIT_W),
    .OUT_DEPTH(OUT_DEPTH)
) u_dvr_chest_chk (
    .clk(clk),
    .rst_n(rst_n),
    .chmat_valid(chmat.valid),
    .chmat_ready(chmat.ready),
    .chmat_pilot(chmat.pilot),
    .chmat_last(chmat.last),
    .chmat_legacy(chmat.legacy),
    .chmat_subcarrier(chmat.subcarrier),
    .chmat_tag(chmat.tag),
    .chmat_nss_m1(chmat.nss_m1),
    .chmat_noise_var(chmat.noise_var),
    .req_valid(fd.req_valid),
    .req_ready(fd.req_ready),
    .req_slot(fd.req_slot),
    .req_bin(fd.req_bin),
    .req_release(fd.req_release),
    .req_priority(fd.req_priority),
    .rsp_valid(fd.rsp_valid),
    .context_fetch(context_pipe[1].valid && context_pipe[1].fetch),
    .queue_push(queue_push),
    .queue_in_ready(queue_in_ready),
    .queue_empty(queue_empty),
    .queue_count(queue_count),
    .credits(credits),
    .abort(abort),
    .noise_valid(noise_valid),
    .plan_fire(plan_fire),
    .plan_ready(plan_ready),
    .smooth_last_read(smoothing && issue_last_read),
    .landing(u_smooth.in_valid),
    .raw_go(u_smooth.raw_go),
    .raw_active(u_smooth.raw_active),
    .mean_active(u_smooth.mean_active),
    .mean_last(u_smooth.mean_last),
    .mean_rotate(u_smooth.mean_rotate),
    .mean_overwrite(u_smooth.mean_write && u_smooth.pending[u_smooth.sum_row]),
    .sum_unlanded(u_smooth.mean_active && u_smooth.mean_row != '0 &&
                  !(u_smooth.land_raw && u_smooth.land_row == u_smooth.mean_row)),
    .mean_write(u_smooth.mean_write),
    .beat_waiting(u_smooth.zero_done && !u_smooth.beat_done),
    .power_phase(u_power.first_phase || u_power.second_phase),
    .rotate_use(rotate_use),
    .noise_busy(u_power.u_noise.align_state != '0 || u_power.u_noise.valid_pipe[0]),
    .power_chain_valid(u_power.chain_valid)
);
