// Pilot measurement of the tracker: correlation, CORDIC and weighted fits.
// One complex multiplier correlates the pilot bins with the expected pilots a
// chain per cycle and the sums over chains share one block shift into the
// CORDIC. The angles left after the predicted phase and ramp are averaged with
// their magnitudes as weights, on the tracker's shared multiplier and
// reciprocal, to give the phase error and the drift error. Every stage carries
// the job it belongs to and drops its data once the tracker moves on.
module dvr_track_measure
  import dvr_pkg::*;
#(
    parameter  int NUM_CHAINS  = MAX_CHAINS,
    parameter  int JOB_W       = 2,
    parameter  int DRIFT_ERR_W = 23,
    parameter  int MULT_A_W    = 28,
    parameter  int MULT_B_W    = 17,
    parameter  int RECIP_IN_W  = 27,
    localparam int EXP_CH_W    = CH_W + 2,
    localparam int CHAIN_IDX_W = (NUM_CHAINS > 1) ? $clog2(NUM_CHAINS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Job in work, start restarts the chain walk
    input logic             start,
    input logic [JOB_W-1:0] job,

    // Pilot bins of all chains, pilots 0 to 3 in order
    input logic                  in_valid,
    input logic [           1:0] in_pilot,
    input bin_t [NUM_CHAINS-1:0] in_bins,

    // Expected pilot of the chain in the multiplier
    output logic        [            1:0] expected_pilot,
    output logic        [CHAIN_IDX_W-1:0] expected_chain,
    input  logic signed [   EXP_CH_W-1:0] expected_re,
    input  logic signed [   EXP_CH_W-1:0] expected_im,

    // Prediction, valid once the pilots leave the CORDIC
    input logic [PHASE_W-1:0] predicted_phase,
    input logic [PHASE_W-1:0] predicted_turn [NUM_PILOT_SC],

    // Shared multiplier, product in the same cycle
    output logic        [                  3:0] mult_users,
    output logic signed [         MULT_A_W-1:0] mult_a,
    output logic signed [         MULT_B_W-1:0] mult_b,
    /* verilator lint_off UNUSEDSIGNAL */  // the products used here fit 40 bits
    input  logic signed [MULT_A_W+MULT_B_W-1:0] mult_product,
    /* verilator lint_on UNUSEDSIGNAL */

    // Shared reciprocal, results of this job only
    output logic                         recip_request,
    output logic                         recip_request_second,
    output logic        [RECIP_IN_W-1:0] recip_data,
    input  logic                         recip_valid,
    input  logic                         recip_second,
    input  logic        [          15:0] recip_mant,
    input  logic signed [           7:0] recip_exp,
    input  logic                         recip_zero,

    // Phase error ready, the multiplier is free in this cycle
    output logic phase_ready,

    output logic                          out_valid,
    output logic        [      JOB_W-1:0] out_job,
    output logic                          out_empty,
    output logic signed [    PHASE_W-1:0] out_phase_error,
    output logic signed [DRIFT_ERR_W-1:0] out_drift_error
);

  localparam int PILOTS = NUM_PILOT_SC;
  localparam int CORR_W = BIN_W + EXP_CH_W + 3;
  localparam int CORDIC_W = 16;
  localparam int CORDIC_ITER = 12;
  localparam int SHIFT_W = $clog2(CORR_W);
  localparam int WEIGHT_W = CORDIC_W;
  localparam int SUM_W_W = WEIGHT_W + 2;
  localparam int SUM_WK2_W = WEIGHT_W + 11;
  localparam int SUM_WT_W = WEIGHT_W + PHASE_W + 2;
  localparam int SUM_WK_W = WEIGHT_W + 7;
  localparam int SUM_WKT_W = WEIGHT_W + PHASE_W + 7;
  localparam int GUARD = 4;
  localparam int QUOT_W = 22;
  localparam int SLOPE_FRAC = 10;
  localparam int NUM_W = SUM_WKT_W + 1;
  localparam int USER_W = JOB_W + 2 + CHAIN_IDX_W;
  localparam logic [CHAIN_IDX_W-1:0] LAST_CHAIN = CHAIN_IDX_W'(NUM_CHAINS - 1);

  // Pilot k times a weight, k = 21 = 16 + 4 + 1 and 7 = 8 - 1
  function automatic logic signed [SUM_WK_W-1:0] weight_times_k(input logic [WEIGHT_W-1:0] weight,
                                                                input logic [1:0] pilot);
    logic signed [SUM_WK_W-1:0] wide;
    logic signed [SUM_WK_W-1:0] product;
    wide = SUM_WK_W'(weight);
    if (pilot == 2'd0 || pilot == 2'd3) product = (wide <<< 4) + (wide <<< 2) + wide;
    else product = (wide <<< 3) - wide;
    return (pilot[1] == 1'b0) ? -product : product;
  endfunction

  function automatic logic signed [SUM_WKT_W-1:0] angle_times_k(
      input logic signed [SUM_WT_W-1:0] weighted, input logic [1:0] pilot);
    logic signed [SUM_WKT_W-1:0] wide;
    logic signed [SUM_WKT_W-1:0] product;
    wide = SUM_WKT_W'(weighted);
    if (pilot == 2'd0 || pilot == 2'd3) product = (wide <<< 4) + (wide <<< 2) + wide;
    else product = (wide <<< 3) - wide;
    return (pilot[1] == 1'b0) ? -product : product;
  endfunction

  // Pilot bins wait here until the multiplier walks their chains
  bin_t [NUM_CHAINS-1:0] held_bins[PILOTS];
  logic [PILOTS-1:0] arrived;
  logic walking;
  logic [1:0] walk_pilot;
  logic [CHAIN_IDX_W-1:0] walk_chain;
  logic walk_fresh;
  logic feed;
  bin_t feed_bin;

  assign walk_fresh = in_valid && in_pilot == walk_pilot;
  assign feed = walking && (arrived[walk_pilot] || walk_fresh);
  assign feed_bin = walk_fresh ? in_bins[walk_chain] : held_bins[walk_pilot][walk_chain];
  assign expected_pilot = walk_pilot;
  assign expected_chain = walk_chain;

  always_ff @(posedge clk) begin
    if (in_valid) held_bins[in_pilot] <= in_bins;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived <= '0;
      walking <= 1'b0;
      walk_pilot <= '0;
      walk_chain <= '0;
    end else if (start) begin
      arrived <= '0;
      walking <= 1'b1;
      walk_pilot <= '0;
      walk_chain <= '0;
    end else begin
      if (in_valid) arrived[in_pilot] <= 1'b1;
      if (feed) begin
        if (walk_chain == LAST_CHAIN) begin
          walk_chain <= '0;
          walk_pilot <= walk_pilot + 1'b1;
          if (walk_pilot == 2'(PILOTS - 1)) walking <= 1'b0;
        end else begin
          walk_chain <= walk_chain + 1'b1;
        end
      end
    end
  end

  // Correlation, bin x conj(expected), one chain a cycle on one complex
  // multiplier and summed over chains as the products come out
  logic mac_valid;
  bin_t mac_bin;
  logic signed [EXP_CH_W-1:0] mac_expected_re;
  logic signed [EXP_CH_W-1:0] mac_expected_im;
  logic [USER_W-1:0] mac_user;

  logic prod_valid;
  logic signed [BIN_W+EXP_CH_W-1:0] re_re;
  logic signed [BIN_W+EXP_CH_W-1:0] im_im;
  logic signed [BIN_W+EXP_CH_W-1:0] re_im;
  logic signed [BIN_W+EXP_CH_W-1:0] im_re;
  logic [USER_W-1:0] prod_user;
  logic [JOB_W-1:0] prod_job;
  logic [1:0] prod_pilot;
  logic [CHAIN_IDX_W-1:0] prod_chain;
  logic prod_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_valid  <= 1'b0;
      prod_valid <= 1'b0;
    end else begin
      mac_valid  <= feed;
      prod_valid <= mac_valid;
    end
  end

  always_ff @(posedge clk) begin
    mac_bin <= feed_bin;
    mac_expected_re <= expected_re;
    mac_expected_im <= expected_im;
    mac_user <= {job, walk_pilot, walk_chain};
    re_re <= mac_bin.re * mac_expected_re;
    im_im <= mac_bin.im * mac_expected_im;
    re_im <= mac_bin.re * mac_expected_im;
    im_re <= mac_bin.im * mac_expected_re;
    prod_user <= mac_user;
  end

  assign {prod_job, prod_pilot, prod_chain} = prod_user;
  assign prod_live = prod_valid && prod_job == job;

  // Sum over chains
  logic corr_valid;
  logic [1:0] corr_pilot;
  logic [JOB_W-1:0] corr_job;
  logic signed [CORR_W-1:0] corr_re;
  logic signed [CORR_W-1:0] corr_im;
  logic corr_live;

  always_ff @(posedge clk) begin
    if (!rst_n) corr_valid <= 1'b0;
    else corr_valid <= prod_live && prod_chain == LAST_CHAIN;
  end

  always_ff @(posedge clk) begin
    if (prod_live) begin
      corr_re <= ((prod_chain == '0) ? '0 : corr_re) + CORR_W'(re_re) + CORR_W'(im_im);
      corr_im <= ((prod_chain == '0) ? '0 : corr_im) + CORR_W'(im_re) - CORR_W'(re_im);
      corr_job <= prod_job;
      corr_pilot <= prod_pilot;
    end
  end

  assign corr_live = corr_valid && corr_job == job;

  // Collect the four sums, and shift them all so that the largest part fits
  // CORDIC_W bits
  logic signed [CORR_W-1:0] held_re[PILOTS];
  logic signed [CORR_W-1:0] held_im[PILOTS];
  logic [CORR_W-1:0] held_bits;
  logic [CORR_W-1:0] all_bits;
  logic [SHIFT_W-1:0] block_shift;

  always_comb begin
    all_bits = (corr_re ^ (corr_re >>> (CORR_W - 1))) | (corr_im ^ (corr_im >>> (CORR_W - 1)));
    if (corr_pilot != 2'd0) all_bits = all_bits | held_bits;
    block_shift = '0;
    for (int b = CORDIC_W - 1; b < CORR_W; b++) begin
      if (all_bits[b]) block_shift = SHIFT_W'(b - (CORDIC_W - 2));
    end
  end

  always_ff @(posedge clk) begin
    if (corr_live) begin
      held_re[corr_pilot] <= corr_re;
      held_im[corr_pilot] <= corr_im;
      held_bits <= all_bits;
    end
  end

  logic issuing;
  logic [1:0] issue_pilot;
  logic [SHIFT_W-1:0] norm_shift;
  logic [JOB_W-1:0] norm_job;
  logic signed [CORDIC_W-1:0] issue_re;
  logic signed [CORDIC_W-1:0] issue_im;

  // Pilot 0 goes to the CORDIC in the cycle of the last sum, with the shift
  // found in that cycle, and pilots 1 to 3 follow
  logic last_sum;
  logic issue_valid;
  logic [1:0] issue_index;
  logic [SHIFT_W-1:0] issue_shift;
  logic [JOB_W-1:0] issue_job;

  assign last_sum = corr_live && corr_pilot == 2'd3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      issue_pilot <= '0;
    end else if (last_sum) begin
      issuing <= 1'b1;
      issue_pilot <= 2'd1;
    end else if (issuing) begin
      issue_pilot <= issue_pilot + 1'b1;
      if (issue_pilot == 2'd3) issuing <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (last_sum) begin
      norm_shift <= block_shift;
      norm_job   <= corr_job;
    end
  end

  assign issue_valid = last_sum || issuing;
  assign issue_index = last_sum ? 2'd0 : issue_pilot;
  assign issue_shift = last_sum ? block_shift : norm_shift;
  assign issue_job = last_sum ? corr_job : norm_job;
  assign issue_re = CORDIC_W'(held_re[issue_index] >>> issue_shift);
  assign issue_im = CORDIC_W'(held_im[issue_index] >>> issue_shift);

  // The CORDIC, vectoring only
  logic vec_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the magnitude is never negative, the rest is unused in vectoring
  logic signed [CORDIC_W:0] vec_magnitude;
  logic signed [CORDIC_W:0] vec_residual;
  logic vec_vector;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PHASE_W-1:0] vec_angle;
  logic [JOB_W+1:0] vec_user;

  dvr_cordic #(
      .DATA_W(CORDIC_W),
      .ITER  (CORDIC_ITER),
      .USER_W(JOB_W + 2)
  ) u_cordic (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (issue_valid),
      .in_vector (1'b1),
      .in_x      (issue_re),
      .in_y      (issue_im),
      .in_phase  ('0),
      .in_user   ({issue_job, issue_index}),
      .out_valid (vec_valid),
      .out_vector(vec_vector),
      .out_x     (vec_magnitude),
      .out_y     (vec_residual),
      .out_phase (vec_angle),
      .out_user  (vec_user)
  );

  // Angle left after the prediction, and its weight
  logic angle_valid;
  logic [1:0] angle_pilot;
  logic [JOB_W-1:0] angle_job;
  logic signed [PHASE_W-1:0] angle;
  logic [WEIGHT_W-1:0] weight;
  logic angle_live;

  always_ff @(posedge clk) begin
    if (!rst_n) angle_valid <= 1'b0;
    else angle_valid <= vec_valid && vec_user[JOB_W+1:2] == job;
  end

  always_ff @(posedge clk) begin
    {angle_job, angle_pilot} <= vec_user;
    angle <= vec_angle - predicted_phase - predicted_turn[vec_user[1:0]];
    weight <= WEIGHT_W'(vec_magnitude);
  end

  assign angle_live = angle_valid && angle_job == job;

  // Products, w t on the shared multiplier
  logic prod2_valid;
  logic [1:0] prod2_pilot;
  logic [JOB_W-1:0] prod2_job;
  logic signed [SUM_WT_W-1:0] weighted_angle;
  logic [WEIGHT_W-1:0] weight_2;
  logic signed [SUM_WK_W-1:0] weight_k;
  logic [SUM_WK2_W-1:0] weight_k2;
  logic prod2_live;

  always_ff @(posedge clk) begin
    if (!rst_n) prod2_valid <= 1'b0;
    else prod2_valid <= angle_live;
  end

  always_ff @(posedge clk) begin
    prod2_pilot <= angle_pilot;
    prod2_job <= angle_job;
    weighted_angle <= SUM_WT_W'(mult_product);
    weight_2 <= weight;
    weight_k <= weight_times_k(weight, angle_pilot);
    // 441 = 512 - 64 - 8 + 1 and 49 = 32 + 16 + 1
    if (angle_pilot == 2'd0 || angle_pilot == 2'd3) begin
      weight_k2 <= (SUM_WK2_W'(weight) << 9) - (SUM_WK2_W'(weight) << 6) -
          (SUM_WK2_W'(weight) << 3) + SUM_WK2_W'(weight);
    end else begin
      weight_k2 <= (SUM_WK2_W'(weight) << 5) + (SUM_WK2_W'(weight) << 4) + SUM_WK2_W'(weight);
    end
  end

  assign prod2_live = prod2_valid && prod2_job == job;

  // Sums over the four pilots
  logic acc_valid;
  logic [1:0] acc_pilot;
  logic [JOB_W-1:0] acc_job;
  logic [SUM_W_W-1:0] sum_w;
  logic [SUM_WK2_W-1:0] sum_wk2;
  logic signed [SUM_WT_W-1:0] sum_wt;
  logic signed [SUM_WK_W-1:0] sum_wk;
  logic signed [SUM_WKT_W-1:0] weighted_angle_k;
  logic signed [SUM_WKT_W-1:0] sum_wkt;

  always_ff @(posedge clk) begin
    if (!rst_n) acc_valid <= 1'b0;
    else acc_valid <= prod2_live;
  end

  always_ff @(posedge clk) begin
    if (prod2_live) begin
      acc_pilot <= prod2_pilot;
      acc_job   <= prod2_job;
      if (prod2_pilot == 2'd0) begin
        sum_w   <= SUM_W_W'(weight_2);
        sum_wk2 <= weight_k2;
        sum_wt  <= weighted_angle;
        sum_wk  <= weight_k;
      end else begin
        sum_w   <= sum_w + SUM_W_W'(weight_2);
        sum_wk2 <= sum_wk2 + weight_k2;
        sum_wt  <= sum_wt + weighted_angle;
        sum_wk  <= sum_wk + weight_k;
      end
      weighted_angle_k <= angle_times_k(weighted_angle, prod2_pilot);
    end
  end

  logic sums_done;
  logic wkt_done;
  logic [JOB_W-1:0] wkt_job;

  assign sums_done = acc_valid && acc_job == job && acc_pilot == 2'd3;

  always_ff @(posedge clk) begin
    if (!rst_n) wkt_done <= 1'b0;
    else wkt_done <= sums_done;
  end

  always_ff @(posedge clk) begin
    if (acc_valid) begin
      sum_wkt <= (acc_pilot == 2'd0) ? weighted_angle_k : sum_wkt + weighted_angle_k;
      wkt_job <= acc_job;
    end
  end

  // Totals held for the divisions
  logic [SUM_WK2_W-1:0] total_wk2;
  logic signed [SUM_WT_W-1:0] total_wt;
  logic signed [SUM_WK_W-1:0] total_wk;
  logic signed [SUM_WKT_W-1:0] total_wkt;
  logic [JOB_W-1:0] total_job;
  logic total_live;

  always_ff @(posedge clk) begin
    if (sums_done) begin
      total_wk2 <= sum_wk2;
      total_wt  <= sum_wt;
      total_wk  <= sum_wk;
    end
    if (wkt_done) begin
      total_wkt <= sum_wkt;
      total_job <= wkt_job;
    end
  end

  assign total_live = total_job == job;

  // 1 / sum w, then 1 / sum w k^2
  logic wkt_live;

  assign wkt_live = wkt_done && wkt_job == job;
  assign recip_request = sums_done || wkt_live;
  assign recip_request_second = wkt_live;
  assign recip_data = wkt_live ? total_wk2 : RECIP_IN_W'(sum_w);

  // Phase error = sum w angle / sum w
  logic phase_step_1;
  logic phase_step_2;
  logic signed [QUOT_W-1:0] phase_quot;
  logic [15:0] phase_mant;
  logic signed [PHASE_W-1:0] phase_error;
  logic empty;

  logic [15:0] slope_mant;
  logic signed [7:0] slope_exp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_step_1 <= 1'b0;
      phase_step_2 <= 1'b0;
    end else begin
      phase_step_1 <= recip_valid && !recip_second;
      phase_step_2 <= phase_step_1 && total_live;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [QUOT_W+16:0] product;
    if (recip_valid && !recip_second) begin
      phase_quot <= QUOT_W'((SUM_WT_W + GUARD)'(total_wt) <<< GUARD >>> (-recip_exp));
      phase_mant <= recip_mant;
      empty <= recip_zero;
    end
    if (recip_valid && recip_second) begin
      slope_mant <= recip_mant;
      slope_exp  <= recip_exp;
    end
    if (phase_step_1 && total_live) begin
      product = (QUOT_W + 17)'(mult_product);
      phase_error <= empty ? '0 :
          PHASE_W'((product + (QUOT_W + 17)'(1 <<< (15 + GUARD - 1))) >>> (15 + GUARD));
    end
  end

  // Drift error = sum w k (angle - phase error) / sum w k^2, scaled by 1024
  logic slope_step_1;
  logic slope_step_2;
  logic slope_step_3;
  logic signed [NUM_W-1:0] numerator;
  logic signed [QUOT_W-1:0] slope_quot;
  logic signed [DRIFT_ERR_W-1:0] drift_error;

  localparam int NUM_SHIFT_W = NUM_W + GUARD + 1;
  localparam logic signed [NUM_SHIFT_W-1:0] QUOT_MAX = NUM_SHIFT_W'((1 <<< (QUOT_W - 1)) - 1);
  localparam logic signed [DRIFT_ERR_W+16:0] DRIFT_MAX =
      (DRIFT_ERR_W + 17)'((1 <<< (DRIFT_ERR_W - 1)) - 1);
  localparam int SLOPE_SHIFT = 15 + GUARD - SLOPE_FRAC;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slope_step_1 <= 1'b0;
      slope_step_2 <= 1'b0;
      slope_step_3 <= 1'b0;
    end else begin
      slope_step_1 <= phase_step_2 && total_live;
      slope_step_2 <= slope_step_1 && total_live;
      slope_step_3 <= slope_step_2 && total_live;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [NUM_SHIFT_W-1:0] scaled;
    logic signed [QUOT_W+16:0] product;
    logic signed [DRIFT_ERR_W+16:0] rounded;
    if (phase_step_2 && total_live) numerator <= NUM_W'(total_wkt) - NUM_W'(mult_product);
    if (slope_step_1) begin
      scaled = (NUM_SHIFT_W'(numerator) <<< GUARD) >>> (-slope_exp);
      if (scaled > QUOT_MAX) slope_quot <= QUOT_W'(QUOT_MAX);
      else if (scaled < -QUOT_MAX) slope_quot <= QUOT_W'(-QUOT_MAX);
      else slope_quot <= QUOT_W'(scaled);
    end
    if (slope_step_2 && total_live) begin
      product = (QUOT_W + 17)'(mult_product);
      rounded = (DRIFT_ERR_W + 17)'((product + (QUOT_W + 17)'(1 <<< (SLOPE_SHIFT - 1)))
                                   >>> SLOPE_SHIFT);
      if (empty) drift_error <= '0;
      else if (rounded > DRIFT_MAX) drift_error <= DRIFT_ERR_W'(DRIFT_MAX);
      else if (rounded < -DRIFT_MAX) drift_error <= DRIFT_ERR_W'(-DRIFT_MAX);
      else drift_error <= DRIFT_ERR_W'(rounded);
    end
  end

  // Shared multiplier requests, w t, then the phase quotient, the numerator
  // and the slope quotient. The schedule keeps them in separate cycles.
  assign mult_users = {
    angle_live, phase_step_1 && total_live, phase_step_2 && total_live, slope_step_2 && total_live
  };

  always_comb begin
    mult_a = MULT_A_W'(angle);
    mult_b = MULT_B_W'($signed({1'b0, weight}));
    if (mult_users[2]) begin
      mult_a = MULT_A_W'(phase_quot);
      mult_b = MULT_B_W'($signed({1'b0, phase_mant}));
    end else if (mult_users[1]) begin
      mult_a = MULT_A_W'(total_wk);
      mult_b = MULT_B_W'(phase_error);
    end else if (mult_users[0]) begin
      mult_a = MULT_A_W'(slope_quot);
      mult_b = MULT_B_W'($signed({1'b0, slope_mant}));
    end
  end

  // Result
  assign phase_ready = slope_step_1 && total_live;

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= slope_step_3 && total_live;
  end

  assign out_job = total_job;
  assign out_empty = empty;
  assign out_phase_error = phase_error;
  assign out_drift_error = drift_error;

endmodule
