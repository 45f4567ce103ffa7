// Decoded bits of one stream in order
interface dvr_bits_if;
  import dvr_pkg::*;

  logic             valid;
  logic             ready;
  logic             data;
  logic             last;
  logic [TAG_W-1:0] tag;

  modport src(output valid, input ready, output data, output last, output tag);
  modport dst(input valid, output ready, input data, input last, input tag);
endinterface
