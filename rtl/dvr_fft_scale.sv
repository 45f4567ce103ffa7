// FFT output stage: block scaling, rounding, saturation and bin framing.
// Every bin is shifted right by its burst's exponent, rounded half up and
// saturated to BIN_W bits, with a flag on every bin that saturated.
module dvr_fft_scale
  import dvr_pkg::*;
#(
    parameter int WIDTH = 22,
    parameter int FRAC  = 3
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input logic                    in_valid,
    input logic signed [WIDTH-1:0] in_re,
    input logic signed [WIDTH-1:0] in_im,

    input  burst_tag_t             queue_tag,
    input  logic       [EXP_W-1:0] queue_exponent,
    output logic                   queue_pop,

    dvr_bin_if.src spectrum,

    output logic               overflow_event,
    output logic [BIN_IDX_W:0] overflow_count
);

  localparam int EXP_MAX = 7;
  localparam int SHIFT_W = $clog2(EXP_MAX + FRAC);
  localparam logic signed [WIDTH-1:0] BIN_MAX = WIDTH'((1 << (BIN_W - 1)) - 1);
  localparam logic signed [WIDTH-1:0] BIN_MIN = -WIDTH'(1 << (BIN_W - 1));

  logic [BIN_IDX_W-1:0] position;
  logic [  SHIFT_W-1:0] shift;

  // Exponents above the supported range are treated as EXP_MAX
  assign shift = (queue_exponent > EXP_W'(EXP_MAX)) ? SHIFT_W'(EXP_MAX + FRAC - 1)
                                                  : SHIFT_W'(queue_exponent) + SHIFT_W'(FRAC - 1);
  assign queue_pop = enable && in_valid && position == '1;

  always_ff @(posedge clk) begin
    if (!rst_n) position <= '0;
    else if (enable && in_valid) position <= position + 1'b1;
  end

  // Shift to one bit below the bin LSB
  logic valid_shifted;
  logic [BIN_IDX_W-1:0] position_shifted;
  burst_tag_t tag_shifted;
  logic [EXP_W-1:0] exponent_shifted;
  logic signed [WIDTH-1:0] shifted_re;
  logic signed [WIDTH-1:0] shifted_im;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_shifted <= 1'b0;
    else if (enable) valid_shifted <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (enable && in_valid) begin
      position_shifted <= position;
      tag_shifted <= queue_tag;
      exponent_shifted <= queue_exponent;
      shifted_re <= in_re >>> shift;
      shifted_im <= in_im >>> shift;
    end
  end

  // Round and saturate
  logic signed [WIDTH-1:0] rounded_re;
  logic signed [WIDTH-1:0] rounded_im;
  logic high_re;
  logic low_re;
  logic high_im;
  logic low_im;
  logic saturated;
  logic [BIN_IDX_W-1:0] reversed;

  assign rounded_re = (shifted_re + WIDTH'(1)) >>> 1;
  assign rounded_im = (shifted_im + WIDTH'(1)) >>> 1;
  assign high_re = rounded_re > BIN_MAX;
  assign low_re = rounded_re < BIN_MIN;
  assign high_im = rounded_im > BIN_MAX;
  assign low_im = rounded_im < BIN_MIN;
  assign saturated = high_re || low_re || high_im || low_im;

  function automatic logic signed [BIN_W-1:0] clamp(input logic signed [BIN_W-1:0] value,
                                                    input logic high, input logic low);
    if (high) return BIN_MAX[BIN_W-1:0];
    if (low) return BIN_MIN[BIN_W-1:0];
    return value;
  endfunction

  always_comb begin
    for (int bit_index = 0; bit_index < BIN_IDX_W; bit_index++) begin
      reversed[bit_index] = position_shifted[BIN_IDX_W-1-bit_index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) spectrum.valid <= 1'b0;
    else if (enable) spectrum.valid <= valid_shifted;
  end

  always_ff @(posedge clk) begin
    if (enable && valid_shifted) begin
      spectrum.data.re <= clamp(rounded_re[BIN_W-1:0], high_re, low_re);
      spectrum.data.im <= clamp(rounded_im[BIN_W-1:0], high_im, low_im);
      spectrum.index <= reversed;
      spectrum.last <= position_shifted == '1;
      spectrum.tag <= tag_shifted;
      spectrum.exponent <= exponent_shifted;
      spectrum.overflow <= saturated;
      overflow_count <= (position_shifted == '0 ? '0 : overflow_count)
          + (BIN_IDX_W + 1)'(saturated);
    end
  end

  assign overflow_event = spectrum.valid && spectrum.ready && spectrum.last && overflow_count != '0;

endmodule
