// Pilot measurement of the tracker: correlation, CORDIC and weighted fits.
// Each pilot's bins are correlated with the expected pilots and summed over
// chains, the four sums share one block shift and go through the CORDIC, and
// the angles left after the predicted phase and ramp are averaged with their
// magnitudes as weights to give the phase error and the drift error.
module dvr_track_measure
  import dvr_pkg::*;
#(
    parameter  int NUM_CHAINS  = MAX_CHAINS,
    parameter  int JOB_W       = 2,
    parameter  int DRIFT_ERR_W = 23,
    localparam int EXP_CH_W    = CH_W + 2
) (
    input logic clk,
    input logic rst_n,

    // Pilot bins with their expected values, pilots 0 to 3 in order
    input logic                         in_valid,
    input logic        [           1:0] in_pilot,
    input logic        [     JOB_W-1:0] in_job,
    input bin_t        [NUM_CHAINS-1:0] in_bins,
    input logic signed [  EXP_CH_W-1:0] in_expected_re[NUM_CHAINS],
    input logic signed [  EXP_CH_W-1:0] in_expected_im[NUM_CHAINS],

    // Prediction, valid once the pilots leave the CORDIC
    input logic [PHASE_W-1:0] predicted_phase,
    input logic [PHASE_W-1:0] predicted_turn [NUM_PILOT_SC],

    output logic                          out_valid,
    output logic        [      JOB_W-1:0] out_job,
    output logic                          out_empty,
    output logic signed [    PHASE_W-1:0] out_phase_error,
    output logic signed [DRIFT_ERR_W-1:0] out_drift_error
);

  localparam int PILOTS = NUM_PILOT_SC;
  localparam int PROD_W = BIN_W + EXP_CH_W + 1;
  localparam int CORR_W = PROD_W + 2;
  localparam int CORDIC_W = 16;
  localparam int CORDIC_ITER = 12;
  localparam int SHIFT_W = $clog2(CORR_W);
  localparam int WEIGHT_W = CORDIC_W;
  localparam int SUM_W_W = WEIGHT_W + 2;
  localparam int SUM_WK2_W = WEIGHT_W + 11;
  localparam int SUM_WT_W = WEIGHT_W + PHASE_W + 2;
  localparam int SUM_WK_W = WEIGHT_W + 7;
  localparam int SUM_WKT_W = WEIGHT_W + PHASE_W + 7;
  localparam int RECIP_IN_W = SUM_WK2_W;
  localparam int GUARD = 4;
  localparam int QUOT_W = 22;
  localparam int SLOPE_FRAC = 10;
  localparam int NUM_W = SUM_WKT_W + 1;

  // Pilot subcarrier and its square
  function automatic logic signed [5:0] pilot_k(input logic [1:0] pilot);
    case (pilot)
      2'd0: return -6'sd21;
      2'd1: return -6'sd7;
      2'd2: return 6'sd7;
      default: return 6'sd21;
    endcase
  endfunction

  // Correlation per chain, conj(expected) x bin
  /* verilator lint_off UNUSEDSIGNAL */  // every chain's valid matches chain 0
  logic [NUM_CHAINS-1:0] prod_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [PROD_W-1:0] prod_re[NUM_CHAINS];
  logic signed [PROD_W-1:0] prod_im[NUM_CHAINS];
  logic [JOB_W+1:0] prod_user[NUM_CHAINS];

  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain
    dvr_cmult #(
        .A_W   (BIN_W),
        .B_W   (EXP_CH_W),
        .OUT_W (PROD_W),
        .SHIFT (0),
        .USER_W(JOB_W + 2)
    ) u_corr (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_conj  (1'b1),
        .in_a_re  (in_bins[c].re),
        .in_a_im  (in_bins[c].im),
        .in_b_re  (in_expected_re[c]),
        .in_b_im  (in_expected_im[c]),
        .in_user  ({in_job, in_pilot}),
        .out_valid(prod_valid[c]),
        .out_re   (prod_re[c]),
        .out_im   (prod_im[c]),
        .out_user (prod_user[c])
    );
  end

  // Sum over chains
  logic corr_valid;
  logic [1:0] corr_pilot;
  logic [JOB_W-1:0] corr_job;
  logic signed [CORR_W-1:0] corr_re;
  logic signed [CORR_W-1:0] corr_im;

  always_ff @(posedge clk) begin
    if (!rst_n) corr_valid <= 1'b0;
    else corr_valid <= prod_valid[0];
  end

  always_ff @(posedge clk) begin
    logic signed [CORR_W-1:0] total_re;
    logic signed [CORR_W-1:0] total_im;
    total_re = '0;
    total_im = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      total_re += CORR_W'(prod_re[c]);
      total_im += CORR_W'(prod_im[c]);
    end
    corr_re <= total_re;
    corr_im <= total_im;
    {corr_job, corr_pilot} <= prod_user[0];
  end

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
    if (corr_valid) begin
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      issue_pilot <= '0;
    end else if (corr_valid && corr_pilot == 2'd3) begin
      issuing <= 1'b1;
      issue_pilot <= '0;
    end else if (issuing) begin
      issue_pilot <= issue_pilot + 1'b1;
      if (issue_pilot == 2'd3) issuing <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (corr_valid && corr_pilot == 2'd3) begin
      norm_shift <= block_shift;
      norm_job   <= corr_job;
    end
  end

  assign issue_re = CORDIC_W'(held_re[issue_pilot] >>> norm_shift);
  assign issue_im = CORDIC_W'(held_im[issue_pilot] >>> norm_shift);

  // The shared CORDIC, vectoring only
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
      .in_valid  (issuing),
      .in_vector (1'b1),
      .in_x      (issue_re),
      .in_y      (issue_im),
      .in_phase  ('0),
      .in_user   ({norm_job, issue_pilot}),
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

  always_ff @(posedge clk) begin
    if (!rst_n) angle_valid <= 1'b0;
    else angle_valid <= vec_valid;
  end

  always_ff @(posedge clk) begin
    {angle_job, angle_pilot} <= vec_user;
    angle <= vec_angle - predicted_phase - predicted_turn[vec_user[1:0]];
    weight <= WEIGHT_W'(vec_magnitude);
  end

  // Products
  logic prod2_valid;
  logic [1:0] prod2_pilot;
  logic [JOB_W-1:0] prod2_job;
  logic signed [SUM_WT_W-1:0] weighted_angle;
  logic [WEIGHT_W-1:0] weight_2;
  logic signed [SUM_WK_W-1:0] weight_k;
  logic [SUM_WK2_W-1:0] weight_k2;

  always_ff @(posedge clk) begin
    if (!rst_n) prod2_valid <= 1'b0;
    else prod2_valid <= angle_valid;
  end

  always_ff @(posedge clk) begin
    prod2_pilot <= angle_pilot;
    prod2_job <= angle_job;
    weighted_angle <= SUM_WT_W'($signed({1'b0, weight}) * angle);
    weight_2 <= weight;
    weight_k <= SUM_WK_W'($signed({1'b0, weight}) * pilot_k(angle_pilot));
    // 441 = 512 - 64 - 8 + 1 and 49 = 32 + 16 + 1
    if (angle_pilot == 2'd0 || angle_pilot == 2'd3) begin
      weight_k2 <= (SUM_WK2_W'(weight) << 9) - (SUM_WK2_W'(weight) << 6) -
          (SUM_WK2_W'(weight) << 3) + SUM_WK2_W'(weight);
    end else begin
      weight_k2 <= (SUM_WK2_W'(weight) << 5) + (SUM_WK2_W'(weight) << 4) + SUM_WK2_W'(weight);
    end
  end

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
    else acc_valid <= prod2_valid;
  end

  always_ff @(posedge clk) begin
    if (prod2_valid) begin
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
      weighted_angle_k <= SUM_WKT_W'(weighted_angle * pilot_k(prod2_pilot));
    end
  end

  logic sums_done;
  logic wkt_done;
  logic [JOB_W-1:0] wkt_job;

  assign sums_done = acc_valid && acc_pilot == 2'd3;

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

  // 1 / sum w, then 1 / sum w k^2, on one reciprocal unit
  logic recip_valid;
  logic [15:0] recip_mant;
  logic signed [7:0] recip_exp;
  logic recip_zero;
  logic recip_user;

  dvr_recip #(
      .IN_W  (RECIP_IN_W),
      .USER_W(1)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sums_done || wkt_done),
      .in_data  (wkt_done ? total_wk2 : RECIP_IN_W'(sum_w)),
      .in_user  (wkt_done),
      .out_valid(recip_valid),
      .out_mant (recip_mant),
      .out_exp  (recip_exp),
      .out_zero (recip_zero),
      .out_user (recip_user)
  );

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
      phase_step_1 <= recip_valid && !recip_user;
      phase_step_2 <= phase_step_1;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [QUOT_W+16:0] product;
    if (recip_valid && !recip_user) begin
      phase_quot <= QUOT_W'((SUM_WT_W + GUARD)'(total_wt) <<< GUARD >>> (-recip_exp));
      phase_mant <= recip_mant;
      empty <= recip_zero;
    end
    if (recip_valid && recip_user) begin
      slope_mant <= recip_mant;
      slope_exp  <= recip_exp;
    end
    if (phase_step_1) begin
      product = phase_quot * $signed({1'b0, phase_mant});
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
      slope_step_1 <= phase_step_2;
      slope_step_2 <= slope_step_1;
      slope_step_3 <= slope_step_2;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [NUM_SHIFT_W-1:0] scaled;
    logic signed [QUOT_W+16:0] product;
    logic signed [DRIFT_ERR_W+16:0] rounded;
    if (phase_step_2) numerator <= NUM_W'(total_wkt) - NUM_W'(phase_error * total_wk);
    if (slope_step_1) begin
      scaled = (NUM_SHIFT_W'(numerator) <<< GUARD) >>> (-slope_exp);
      if (scaled > QUOT_MAX) slope_quot <= QUOT_W'(QUOT_MAX);
      else if (scaled < -QUOT_MAX) slope_quot <= QUOT_W'(-QUOT_MAX);
      else slope_quot <= QUOT_W'(scaled);
    end
    if (slope_step_2) begin
      product = slope_quot * $signed({1'b0, slope_mant});
      rounded = (DRIFT_ERR_W + 17)'((product + (QUOT_W + 17)'(1 <<< (SLOPE_SHIFT - 1)))
                                   >>> SLOPE_SHIFT);
      if (empty) drift_error <= '0;
      else if (rounded > DRIFT_MAX) drift_error <= DRIFT_ERR_W'(DRIFT_MAX);
      else if (rounded < -DRIFT_MAX) drift_error <= DRIFT_ERR_W'(-DRIFT_MAX);
      else drift_error <= DRIFT_ERR_W'(rounded);
    end
  end

  // Result
  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= slope_step_3;
  end

  assign out_job = total_job;
  assign out_empty = empty;
  assign out_phase_error = phase_error;
  assign out_drift_error = drift_error;

endmodule
