// Buses between the stages of the prep QR
/* verilator lint_off UNUSEDPARAM */  // each stage uses some of the sizes
interface dvr_mimo_prep_qr_if #(
    parameter int NUM_CHAINS  = dvr_pkg::MAX_CHAINS,
    parameter int NUM_STREAMS = dvr_pkg::MAX_STREAMS,
    parameter int LANES       = NUM_STREAMS > 2 ? 2 : 1,
    parameter int BANKS       = NUM_STREAMS > 2 ? 2 : 1,
    parameter int DEPTH       = 16 * NUM_STREAMS,
    parameter int ADDR_W      = $clog2(DEPTH),
    parameter int ID_W        = NUM_STREAMS > 1 ? $clog2(NUM_STREAMS) : 1,
    parameter int SEQ_W       = 3,
    parameter int AGE_LEN     = 24
);
  /* verilator lint_on UNUSEDPARAM */
  import dvr_pkg::*;
  import dvr_mimo_prep_pkg::*;

  localparam int NUM_ROWS = NUM_CHAINS + NUM_STREAMS;

  typedef logic [STREAM_W-1:0] id_t;
  typedef entry_t [NUM_ROWS-1:0] column_t;

  // A pivot and its 1/sqrt, from the 1/sqrt to the row word
  typedef struct packed {
    side_t                    side;
    logic [ADDR_W-1:0]        base;
    logic [SEQ_W-1:0]         seq;
    logic [STREAM_W-1:0]      step;
    id_t                      pivot;
    logic [NORM_W-1:0]        norm;
    logic [MANT_W-1:0]        inv_mant;
    logic signed [EXPO_W-1:0] inv_exp;
  } info_t;

  // A column in flight through a lane, with the job it belongs to
  typedef struct packed {
    logic                valid;
    side_t               side;
    logic [ADDR_W-1:0]   base;
    logic [SEQ_W-1:0]    seq;
    logic [STREAM_W-1:0] step;
    id_t                 index;
    id_t                 id;
    logic                picked;
  } tag_t;

  // Configuration of the pass, constant while a subcarrier is inside
  logic [STREAM_W-1:0] nss_m1;
  logic beamformed;
  logic [4:0] frame;

  // Store place and sequence label of the subcarrier at the input
  logic [ADDR_W-1:0] in_base;
  logic [SEQ_W-1:0] in_seq;
  logic start_first;

  // Step ages and pivots
  logic [AGE_LEN-1:0] age[NUM_STREAMS];
  logic inv_valid;
  info_t inv_info;

  // Store reads and update writes
  logic [BANKS-1:0] rd_en;
  logic [ADDR_W-1:0] rd_addr[BANKS];
  logic [BANKS-1:0] rd_pivot;
  tag_t rd_tag[BANKS];
  logic upd_write;
  logic upd_bank;
  logic [ADDR_W-1:0] upd_addr;
  column_t upd_column;

  // Store read data
  tag_t x0_tag[BANKS];
  column_t x0_column[BANKS];
  column_t pivot_column;

  // Lane results
  chan_t [NUM_ROWS-1:0] q[NUM_STREAMS];
  info_t q_info[NUM_STREAMS];
  tag_t x2_tag[LANES];
  entry_t x2_r[LANES];
  /* verilator lint_off UNUSEDSIGNAL */  // picked is for the lanes only
  tag_t norm_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NORM_W-1:0] norm_value;

  modport step(
      input nss_m1,
      input beamformed,
      input in_base,
      input in_seq,
      input start_first,
      input norm_tag,
      input norm_value,
      output age,
      output inv_valid,
      output inv_info,
      output rd_en,
      output rd_addr,
      output rd_pivot,
      output rd_tag
  );

  modport store(
      input in_base,
      input rd_en,
      input rd_addr,
      input rd_pivot,
      input rd_tag,
      input upd_write,
      input upd_bank,
      input upd_addr,
      input upd_column,
      output x0_tag,
      output x0_column,
      output pivot_column
  );

  modport lanes(
      input nss_m1,
      input beamformed,
      input inv_valid,
      input inv_info,
      input x0_tag,
      input x0_column,
      input pivot_column,
      output upd_write,
      output upd_bank,
      output upd_addr,
      output upd_column,
      output q,
      output q_info,
      output x2_tag,
      output x2_r,
      output norm_tag,
      output norm_value
  );

  modport rows(
      input nss_m1,
      input beamformed,
      input frame,
      input age,
      input q,
      input q_info,
      input x2_tag,
      input x2_r
  );
endinterface
