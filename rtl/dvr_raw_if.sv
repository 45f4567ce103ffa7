// Raw sample sets from the front end to the AGC and detector
interface dvr_raw_if #(
    parameter int NUM_CHAINS = dvr_pkg::MAX_CHAINS
);
  import dvr_pkg::*;

  logic                     valid;
  sample_t [NUM_CHAINS-1:0] data;
  logic                     clip;
  logic                     dc_settled;

  modport src(output valid, output data, output clip, output dc_settled);
  modport dst(input valid, input data, input clip, input dc_settled);
endinterface
