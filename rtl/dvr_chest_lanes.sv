// Multipliers of the channel estimator, three per chain. The power sums use
// them in the sum pass and the smoothing rotators in the estimate pass, which
// never overlap, so the operands are chosen before a single product. Every
// product is registered and comes back on the cycle after its operands.
module dvr_chest_lanes
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS = MAX_CHAINS,
    parameter int LANES      = 3,
    parameter int A_W        = 19,
    parameter int B_W        = 17
) (
    input  logic                        clk,
    input  logic                        select_smooth,
    input  logic signed [      A_W-1:0] power_a      [NUM_CHAINS][LANES],
    input  logic signed [      B_W-1:0] power_b      [NUM_CHAINS][LANES],
    input  logic signed [      A_W-1:0] smooth_a     [NUM_CHAINS][LANES],
    input  logic signed [      B_W-1:0] smooth_b     [NUM_CHAINS][LANES],
    output logic signed [A_W+B_W-1:0] product      [NUM_CHAINS][LANES]
);

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [A_W-1:0] factor_a;
        logic signed [B_W-1:0] factor_b;
        factor_a = select_smooth ? smooth_a[c][lane] : power_a[c][lane];
        factor_b = select_smooth ? smooth_b[c][lane] : power_b[c][lane];
        product[c][lane] <= factor_a * factor_b;
      end
    end
  end

endmodule
