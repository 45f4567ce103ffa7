// LLRs of one subcarrier of one stream, first bit in element 0
interface dvr_llr_if;
  import dvr_pkg::*;

  logic                                  valid;
  logic                                  ready;
  logic signed [MAX_BPSC-1:0][LLR_W-1:0] data;
  modulation_e                           modulation;
  logic [STREAM_W-1:0]                   stream;
  logic                                  last;
  logic [TAG_W-1:0]                      tag;

  modport src(
      output valid,
      input ready,
      output data,
      output modulation,
      output stream,
      output last,
      output tag
  );
  modport dst(
      input valid,
      output ready,
      input data,
      input modulation,
      input stream,
      input last,
      input tag
  );
endinterface
