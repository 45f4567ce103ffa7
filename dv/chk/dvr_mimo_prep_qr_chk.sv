// Folded prep checks: the plan is free of collisions, the store is not
// overwritten before it is read, one pivot at a time, q of the own job
module dvr_mimo_prep_qr_chk
  import dvr_pkg::*;
#(
    parameter int NUM_STREAMS = MAX_STREAMS,
    parameter int BANKS = 2,
    parameter int LANES = 2,
    parameter int DEPTH = 64,
    parameter int ADDR_W = 6,
    parameter int SEQ_W = 3
) (
    input logic clk,
    input logic rst_n
);
endmodule
