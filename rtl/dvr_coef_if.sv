// Coefficient store rows: prep writes one stream row per subcarrier and the
// detector reads rows already written, gated by the written-row count and the
// pass (legacy or MIMO) they belong to
interface dvr_coef_if #(
    parameter int NUM_CHAINS = dvr_pkg::MAX_CHAINS,
    parameter int NUM_STREAMS = dvr_pkg::MAX_STREAMS
);
  import dvr_pkg::*;

  localparam int ROW_ADDR_W = $clog2(NUM_DATA_SC * NUM_STREAMS);
  localparam int FILTER_SHIFT_W = 6;

  typedef struct packed {
    logic [STREAM_W-1:0]                   stream;
    chan_t [NUM_CHAINS-1:0]                filter;
    chan_t [NUM_STREAMS-1:0]               cancel;
    logic [SINR_W-1:0]                     sinr;
    logic [FILTER_SHIFT_W-1:0]             shift;
  } coef_row_t;

  logic                  wr_valid;
  logic [ROW_ADDR_W-1:0] wr_addr;
  coef_row_t             wr_row;
  /* verilator lint_off UNUSEDSIGNAL */  // the last row of a pass, for the checkers
  logic                  wr_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  wr_first;
  logic [TAG_W-1:0]      wr_tag;
  logic                  wr_legacy;

  logic                  rd_valid;
  logic [ROW_ADDR_W-1:0] rd_addr;
  logic                  rd_data_valid;
  coef_row_t             rd_row;
  logic [ROW_ADDR_W:0]   rows_written;

  modport prep(
      output wr_valid,
      output wr_addr,
      output wr_row,
      output wr_done,
      output wr_first,
      output wr_tag,
      output wr_legacy
  );
  modport store(
      input wr_valid,
      input wr_addr,
      input wr_row,
      input wr_first,
      input wr_tag,
      input rd_valid,
      input rd_addr,
      output rd_data_valid,
      output rd_row,
      output rows_written
  );
  modport det(
      output rd_valid,
      output rd_addr,
      input rd_data_valid,
      input rd_row,
      input rows_written,
      input wr_tag,
      input wr_legacy
  );
endinterface
