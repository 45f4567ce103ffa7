// Channel matrix of one subcarrier, chains by streams, with the noise variance
interface dvr_chmat_if #(
    parameter int NUM_CHAINS = dvr_pkg::MAX_CHAINS,
    parameter int NUM_STREAMS = dvr_pkg::MAX_STREAMS
);
  import dvr_pkg::*;

  logic                                        valid;
  logic                                        ready;
  chan_t [NUM_STREAMS-1:0][NUM_CHAINS-1:0]     data;
  logic [SC_IDX_W-1:0]                         subcarrier;
  logic                                        pilot;
  logic                                        last;
  logic                                        legacy;
  logic [TAG_W-1:0]                            tag;
  logic [STREAM_W-1:0]                         nss_m1;
  logic                                        beamformed;
  noise_t                                      noise_var;

  modport src(
      output valid,
      input ready,
      output data,
      output subcarrier,
      output pilot,
      output last,
      output legacy,
      output tag,
      output nss_m1,
      output beamformed,
      output noise_var
  );
  modport dst(
      input valid,
      output ready,
      input data,
      input subcarrier,
      input pilot,
      input last,
      input legacy,
      input tag,
      input nss_m1,
      input beamformed,
      input noise_var
  );
endinterface
