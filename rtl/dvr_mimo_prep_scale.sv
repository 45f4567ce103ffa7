// Pivot scaler of the prep. A pivot column times its 1/sqrt mantissa, rounded
// and saturated into q, half a column per cycle on one set of multipliers.
// The first half is taken from the input cycle, the second half is parked
// for the next, and the whole q comes out two cycles after the input with
// the sum and difference of its parts for the three-multiply products.
module dvr_mimo_prep_scale
  import dvr_pkg::*;
  import dvr_mimo_prep_pkg::*;
#(
    parameter int NUM_ROWS = 8,
    parameter int USER_W   = 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    input  logic        [  MANT_W-1:0]         in_mant,
    input  logic signed [  EXPO_W-1:0]         in_exp,
    input  entry_t      [NUM_ROWS-1:0]         in_column,
    input  logic        [  USER_W-1:0]         in_user,
    output logic                               out_valid,
    output chan_t       [NUM_ROWS-1:0]         out_q,
    output logic signed [NUM_ROWS-1:0][CH_W:0] out_sum,
    output logic signed [NUM_ROWS-1:0][CH_W:0] out_diff,
    output logic        [  USER_W-1:0]         out_user
);

  localparam int HALF = (NUM_ROWS + 1) / 2;
  localparam int PROD_W = ENTRY_W + MANT_W + 1;

  typedef logic signed [PROD_W-1:0] prod_t;

  typedef struct packed {
    chan_t                value;
    logic signed [CH_W:0] sum;
    logic signed [CH_W:0] diff;
  } q_entry_t;

  logic second;
  logic [USER_W-1:0] user[2];
  entry_t [HALF-1:0] rest;
  logic [MANT_W-1:0] mant_held;
  logic signed [EXPO_W-1:0] exp_held;
  prod_t [HALF-1:0] prod_re;
  prod_t [HALF-1:0] prod_im;
  q_entry_t [HALF-1:0] rounded;
  q_entry_t [HALF-1:0] first_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      second <= in_valid;
      out_valid <= second;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mant_held <= in_mant;
      exp_held  <= in_exp;
      user[0]   <= in_user;
      for (int k = 0; k < HALF; k++) rest[k] <= HALF + k < NUM_ROWS ? in_column[HALF+k] : '0;
    end
    user[1] <= user[0];
  end

  // One set of multipliers, first on the input column, then on the parked half
  always_ff @(posedge clk) begin
    if (in_valid || second) begin
      for (int k = 0; k < HALF; k++) begin
        entry_t entry;
        logic [MANT_W-1:0] mant;
        entry = in_valid ? in_column[k] : rest[k];
        mant  = in_valid ? in_mant : mant_held;
        prod_re[k] <= entry.re * $signed({1'b0, mant});
        prod_im[k] <= entry.im * $signed({1'b0, mant});
      end
    end
  end

  always_comb begin
    for (int k = 0; k < HALF; k++) begin
      logic signed [CH_W-1:0] q_re;
      logic signed [CH_W-1:0] q_im;
      q_re = CH_W'(saturate(shift_round(64'(prod_re[k]), ENTRY_FRAC - int'(exp_held)), CH_W));
      q_im = CH_W'(saturate(shift_round(64'(prod_im[k]), ENTRY_FRAC - int'(exp_held)), CH_W));
      rounded[k].value.re = q_re;
      rounded[k].value.im = q_im;
      rounded[k].sum = (CH_W + 1)'(q_re) + (CH_W + 1)'(q_im);
      rounded[k].diff = (CH_W + 1)'(q_re) - (CH_W + 1)'(q_im);
    end
  end

  always_ff @(posedge clk) begin
    if (second) first_half <= rounded;
  end

  always_comb begin
    out_user = user[1];
    for (int k = 0; k < HALF; k++) begin
      out_q[k] = first_half[k].value;
      out_sum[k] = first_half[k].sum;
      out_diff[k] = first_half[k].diff;
      if (HALF + k < NUM_ROWS) begin
        out_q[HALF+k] = rounded[k].value;
        out_sum[HALF+k] = rounded[k].sum;
        out_diff[HALF+k] = rounded[k].diff;
      end
    end
  end

endmodule
