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

  // Shift window of a product, q plus a rounding bit and a guard bit
  localparam int WINDOW_W = CH_W + 2;
  localparam int LEFT_MAX = CH_W - 1;
  localparam int AMOUNT_W = $clog2(PROD_W + LEFT_MAX + 1);
  localparam int KEPT_W = $clog2(PROD_W + 1);
  localparam int REFERENCE_W = 64;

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
  logic [AMOUNT_W-1:0] amount_held;
  logic wide_held;
  logic [KEPT_W-1:0] kept_held;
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

  // Shift decode, registered on the input so that the rounding of q starts
  // from flops. A product moves right by amount_held - LEFT_MAX. A left shift
  // of CH_W or more can only saturate or give 0, and wide_held marks it.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      int shift;
      shift = ENTRY_FRAC - int'(in_exp);
      amount_held <= AMOUNT_W'(shift < -LEFT_MAX ? 0 : shift > PROD_W ? PROD_W + LEFT_MAX :
                               shift + LEFT_MAX);
      wide_held <= shift < -LEFT_MAX;
      kept_held <= KEPT_W'(REFERENCE_W + shift < 0 ? 0 :
                           REFERENCE_W + shift > PROD_W ? PROD_W : REFERENCE_W + shift);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mant_held <= in_mant;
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

  // Rounded and saturated q of one product, the same bits as saturate and
  // shift_round of the package. Only a window of WINDOW_W bits is shifted,
  // and the product bits above it decide the saturation on their own. The
  // rounding bit is kept apart as a carry, so that q and its sum and
  // difference each take one adder after the saturation.
  typedef struct packed {
    logic signed [CH_W:0] base;
    logic                 carry;
  } part_t;

  function automatic part_t scaled(input prod_t value);
    logic signed [PROD_W+CH_W-1:0] widened;
    logic signed [WINDOW_W-1:0] window;
    logic [PROD_W:0] with_zero;
    logic sign;
    logic outside;
    logic kept_zero;
    part_t part;

    widened = {value, CH_W'(0)};
    window = WINDOW_W'(widened >>> amount_held);
    sign = value[PROD_W-1];
    outside = 1'b0;
    for (int b = 1; b < PROD_W - 1; b++) begin
      if (b > int'(amount_held) && value[b] != sign) outside = 1'b1;
    end

    // Window values that round past the limits of q
    if (!window[CH_W+1] && (window[CH_W] || &window[CH_W-1:0])) outside = 1'b1;
    if (window[CH_W+1] && !window[CH_W] && !(&window[CH_W-1:0])) outside = 1'b1;

    // The package shifts left in 64 bits, which drops the product bits past
    // REFERENCE_W, so a wide shift saturates on the sign of what is left.
    kept_zero = 1'b1;
    for (int b = 0; b < PROD_W; b++) begin
      if (b < int'(kept_held) && value[b]) kept_zero = 1'b0;
    end
    with_zero = {value, 1'b0};

    part.base = window[WINDOW_W-1:1];
    part.carry = window[0];
    if (wide_held) begin
      sign = with_zero[kept_held];
      outside = !kept_zero;
      part = '0;
    end
    if (outside) begin
      part.base = sign ? (CH_W + 1)'(-(2 ** (CH_W - 1))) : (CH_W + 1)'(2 ** (CH_W - 1) - 1);
      part.carry = 1'b0;
    end
    return part;
  endfunction

  always_comb begin
    for (int k = 0; k < HALF; k++) begin
      part_t part_re;
      part_t part_im;
      part_re = scaled(prod_re[k]);
      part_im = scaled(prod_im[k]);
      rounded[k].value.re = CH_W'(part_re.base + part_re.carry);
      rounded[k].value.im = CH_W'(part_im.base + part_im.carry);
      rounded[k].sum = part_re.base + part_im.base + part_re.carry + part_im.carry;
      rounded[k].diff = part_re.base - part_im.base + part_re.carry - part_im.carry;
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
