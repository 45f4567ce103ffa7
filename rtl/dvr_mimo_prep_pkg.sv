// Word formats and constants shared by the prep stages
package dvr_mimo_prep_pkg;
  import dvr_pkg::*;

  /* verilator lint_off UNUSEDPARAM */  // each stage uses some of the constants

  // Column entries are chan_t LSBs with ENTRY_FRAC fraction bits
  localparam int ENTRY_W = 24;
  localparam int ENTRY_FRAC = 6;
  localparam int NORM_W = 50;
  localparam int NORM_FRAC = 2 * ENTRY_FRAC;
  localparam int MANT_W = 16;
  localparam int EXPO_W = 8;

  // Radicand of the sigma 1/sqrt, the noise mantissa doubled for an odd exponent
  localparam int RADICAND_W = NOISE_MANT_W + 1;

  // Slot store of one step stage
  localparam int SLOTS = 8;
  localparam int SLOT_W = $clog2(SLOTS);

  // Row coefficient formats
  localparam int CANCEL_FRAC = 10;
  localparam int SHIFT_W = 6;

  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    logic signed [ENTRY_W-1:0] re;
    logic signed [ENTRY_W-1:0] im;
  } entry_t;

  typedef struct packed {
    logic [SC_IDX_W-1:0] subcarrier;
    logic [TAG_W-1:0]    tag;
    logic                last;
    logic                legacy;
    logic [STREAM_W-1:0] nss_m1;
    logic                beamformed;
    noise_t              noise_var;
  } side_t;

  // Rounded arithmetic right shift by a signed amount, negative shifts go left
  function automatic logic signed [63:0] shift_round(input logic signed [63:0] value,
                                                     input int shift);
    logic signed [63:0] result;
    if (shift <= 0) begin
      result = value <<< (-shift);
    end else if (shift >= 63) begin
      result = '0;
    end else begin
      result = (value + (64'sd1 <<< (shift - 1))) >>> shift;
    end
    return result;
  endfunction

  function automatic logic [RADICAND_W-1:0] noise_radicand(input noise_t noise);
    return noise.exponent[0] ? {noise.mantissa, 1'b0} : {1'b0, noise.mantissa};
  endfunction

  // value x 2^E of a noise variance, shifted right by shift and rounded
  /* verilator lint_off UNUSEDSIGNAL */  // the mantissa is in value already
  function automatic logic signed [63:0] noise_shift(input logic signed [63:0] value,
                                                     input noise_t noise, input int shift);
    return shift_round(value, shift - int'(noise.exponent));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic signed [63:0] noise_norm(input noise_t noise);
    return noise_shift(64'(noise.mantissa), noise, -NORM_FRAC);
  endfunction

  function automatic logic signed [63:0] saturate(input logic signed [63:0] value, input int width);
    logic signed [63:0] top;
    top = (64'sd1 <<< (width - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  // Square from the partial products on and above the diagonal, each row
  // of cross terms shifted once more to count it twice. This takes a third
  // less area than a multiply.
  function automatic logic [2*ENTRY_W-1:0] square_of(input logic signed [ENTRY_W-1:0] value);
    logic [  ENTRY_W-1:0] magnitude;
    logic [2*ENTRY_W-1:0] total;
    magnitude = value < 0 ? ENTRY_W'(-value) : ENTRY_W'(value);
    total = '0;
    for (int i = 0; i < ENTRY_W; i++) begin
      logic [ENTRY_W-1:0] row;
      row = magnitude & {ENTRY_W{magnitude[i]}} & ~((ENTRY_W'(2) << i) - ENTRY_W'(1));
      total += ((2 * ENTRY_W)'(magnitude[i]) << (2 * i)) + ((2 * ENTRY_W)'(row) << (i + 1));
    end
    return total;
  endfunction

endpackage
