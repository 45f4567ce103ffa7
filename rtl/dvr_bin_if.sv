// FFT bins in bit-reversed order with the block exponent of the burst
interface dvr_bin_if;
  import dvr_pkg::*;

  logic                 valid;
  logic                 ready;
  bin_t                 data;
  logic [BIN_IDX_W-1:0] index;
  logic                 last;
  burst_tag_t           tag;
  logic [EXP_W-1:0]     exponent;
  // Per-bin saturation flag for the checkers, the FD buffer keeps only the exponent
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  modport src(
      output valid,
      input ready,
      output data,
      output index,
      output last,
      output tag,
      output exponent,
      output overflow
  );
  modport dst(
      input valid,
      output ready,
      input data,
      input index,
      input last,
      input tag,
      input exponent,
      input overflow
  );
endinterface
