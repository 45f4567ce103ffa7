// Payload words, byte 0 in the low byte, keep marking valid bytes
interface dvr_word_if;
  import dvr_pkg::*;

  logic             valid;
  logic             ready;
  logic [31:0]      data;
  logic [3:0]       keep;
  logic             last;
  logic [TAG_W-1:0] tag;

  modport src(output valid, input ready, output data, output keep, output last, output tag);
  modport dst(input valid, output ready, input data, input keep, input last, input tag);
endinterface
