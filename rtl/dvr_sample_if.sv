// Sample sets for all chains, one strobe per set
interface dvr_sample_if #(
    parameter int NUM_CHAINS = dvr_pkg::MAX_CHAINS
);
  import dvr_pkg::*;

  logic                            valid;
  sample_t [NUM_CHAINS-1:0]        data;

  modport src(output valid, output data);
  modport dst(input valid, input data);
endinterface
