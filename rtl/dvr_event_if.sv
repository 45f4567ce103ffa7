// A tagged event with a small payload, one cycle per event
interface dvr_event_if #(
    parameter int DATA_W = 32
);
  import dvr_pkg::*;

  logic              valid;
  logic [TAG_W-1:0]  tag;
  logic [DATA_W-1:0] data;

  modport src(output valid, output tag, output data);
  modport dst(input valid, input tag, input data);
endinterface
