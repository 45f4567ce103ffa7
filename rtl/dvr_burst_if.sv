// One chain's 64-sample window into an FFT pipeline
interface dvr_burst_if;
  import dvr_pkg::*;

  logic       valid;
  logic       ready;
  sample_t    data;
  logic       last;
  burst_tag_t tag;
  logic [EXP_W-1:0] exponent;

  modport src(output valid, input ready, output data, output last, output tag, output exponent);
  modport dst(input valid, output ready, input data, input last, input tag, input exponent);
endinterface
