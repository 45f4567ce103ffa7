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

  // Noise variance LSB is 2^NOISE_SHIFT chan_t LSB squared
  localparam int NOISE_SHIFT = 4;

  // Entries 0 to MAX_CHAINS-1 hold the channel, the rest the sigma I rows
  localparam int NUM_ROWS = MAX_CHAINS + MAX_STREAMS;

  // Slot memory of one step stage
  localparam int SLOTS = 8;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int WORDS_PER_SLOT = 2 * MAX_STREAMS;
  localparam int WORD_IDX_W = $clog2(WORDS_PER_SLOT);
  localparam int WORD_COUNT_W = WORD_IDX_W + 1;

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
    logic [NOISE_W-1:0]  noise_var;
  } side_t;

  // A column of the working matrix, or a finished QR step travelling to the
  // row stage. Both share one word so that every stage forwards them alike.
  typedef struct packed {
    side_t                    side;
    logic                     first;
    logic                     final_word;
    logic                     is_row;
    logic                     picked;
    logic [STREAM_W-1:0]      stream;
    logic [STREAM_W-1:0]      qr_index;
    entry_t [NUM_ROWS-1:0]    entry;
    logic [NORM_W-1:0]        norm;
    chan_t [MAX_CHAINS-1:0]   q_top;
    entry_t [MAX_STREAMS-1:0] cancel;
    logic [MAX_STREAMS-1:0]   cancel_valid;
    logic [NORM_W-1:0]        resid;
    logic [MANT_W-1:0]        inv_mant;
    logic signed [EXPO_W-1:0] inv_exp;
  } prep_word_t;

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
