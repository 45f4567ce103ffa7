// Word link between the prep stages
interface dvr_mimo_prep_link_if #(
    parameter int NUM_CHAINS  = dvr_pkg::MAX_CHAINS,
    parameter int NUM_STREAMS = dvr_pkg::MAX_STREAMS
);
  import dvr_pkg::*;
  import dvr_mimo_prep_pkg::*;

  // Entries 0 to NUM_CHAINS-1 of a column hold the channel, the rest the
  // sigma I rows
  localparam int NUM_ROWS = NUM_CHAINS + NUM_STREAMS;
  localparam int COLUMN_W = NUM_ROWS * $bits(entry_t);
  localparam int ROW_FIELDS_W = NUM_CHAINS * $bits(
      chan_t
  ) + NUM_STREAMS * ($bits(
      entry_t
  ) + 1) + NORM_W + MANT_W + EXPO_W;
  // One spare bit at least, so that both sides of the union can be padded
  localparam int BODY_W = (COLUMN_W > ROW_FIELDS_W ? COLUMN_W : ROW_FIELDS_W) + 1;

  typedef struct packed {
    logic [BODY_W-COLUMN_W-1:0] spare;
    entry_t [NUM_ROWS-1:0]      entry;
  } column_t;

  typedef struct packed {
    logic [BODY_W-ROW_FIELDS_W-1:0] spare;
    chan_t [NUM_CHAINS-1:0]         q_top;
    entry_t [NUM_STREAMS-1:0]       cancel;
    logic [NUM_STREAMS-1:0]         cancel_valid;
    logic [NORM_W-1:0]              resid;
    logic [MANT_W-1:0]              inv_mant;
    logic signed [EXPO_W-1:0]       inv_exp;
  } row_fields_t;

  // A column and a finished step never need the same fields
  typedef union packed {
    column_t     column;
    row_fields_t row;
  } body_t;

  // A column of the working matrix, or a finished QR step travelling to the
  // row stage. Both share one word so that every stage forwards them alike.
  typedef struct packed {
    side_t               side;
    logic                first;
    logic                final_word;
    logic                is_row;
    logic                picked;
    logic [STREAM_W-1:0] stream;
    logic [STREAM_W-1:0] qr_index;
    logic [NORM_W-1:0]   norm;
    body_t               body;
  } word_t;

  logic  valid;
  word_t word;

  modport src(output valid, output word);
  modport dst(input valid, input word);
endinterface
