// Soft symbols of one stream and subcarrier with their SINR
interface dvr_soft_if;
  import dvr_pkg::*;

  logic                  valid;
  logic                  ready;
  soft_t                 data;
  logic [SINR_W-1:0]     sinr;
  logic [STREAM_W-1:0]   stream;
  // The deinterleaver counts subcarriers itself, so only the checkers read this
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SC_IDX_W-1:0]   subcarrier;
  /* verilator lint_on UNUSEDSIGNAL */
  modulation_e           modulation;
  logic                  last;
  logic [TAG_W-1:0]      tag;

  modport src(
      output valid,
      input ready,
      output data,
      output sinr,
      output stream,
      output subcarrier,
      output modulation,
      output last,
      output tag
  );
  modport dst(
      input valid,
      output ready,
      input data,
      input sinr,
      input stream,
      input subcarrier,
      input modulation,
      input last,
      input tag
  );
endinterface
