// One complex product lane of the prep, a column of NUM_ROWS entries times q.
// A projection forms conj(q) a row by row for the sum r = q^H a, and an
// update forms r q for every row. Both share the three real multiplies per
// row, only the q sum and difference swap places.
module dvr_mimo_prep_lane
  import dvr_pkg::*;
  import dvr_mimo_prep_pkg::*;
#(
    parameter int NUM_ROWS = 8,
    parameter int OUT_W    = ENTRY_W + MANT_W + 4
) (
    input  logic                                  clk,
    input  logic                                  update,
    input  entry_t      [NUM_ROWS-1:0]            operand,
    input  chan_t       [NUM_ROWS-1:0]            q,
    input  logic signed [NUM_ROWS-1:0][   CH_W:0] q_sum,
    input  logic signed [NUM_ROWS-1:0][   CH_W:0] q_diff,
    output logic signed [NUM_ROWS-1:0][OUT_W-1:0] out_re,
    output logic signed [NUM_ROWS-1:0][OUT_W-1:0] out_im
);

  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_ROWS; k++) begin
      logic signed [ENTRY_W:0] operand_sum;
      logic signed [OUT_W-1:0] common;
      logic signed [CH_W:0] for_im;
      logic signed [CH_W:0] for_re;
      operand_sum = (ENTRY_W + 1)'(operand[k].re) + (ENTRY_W + 1)'(operand[k].im);
      common = q[k].re * operand_sum;
      for_im = update ? q_sum[k] : q_diff[k];
      for_re = update ? q_diff[k] : q_sum[k];
      out_re[k] <= common - operand[k].im * for_im;
      out_im[k] <= common - operand[k].re * for_re;
    end
  end

endmodule
