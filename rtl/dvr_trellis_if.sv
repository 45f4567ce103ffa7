// One rate-1/2 trellis step: LLRs for the g0 and g1 outputs, zero where punctured
interface dvr_trellis_if;
  import dvr_pkg::*;

  logic                         valid;
  logic                         ready;
  logic signed [1:0][LLR_W-1:0] llr;
  logic                         first;
  logic                         last;
  logic [TAG_W-1:0]             tag;

  modport src(output valid, input ready, output llr, output first, output last, output tag);
  modport dst(input valid, output ready, input llr, input first, input last, input tag);
endinterface
