// Register-exchange survivor store, one path register per state
module dvr_viterbi_survivor
  import dvr_pkg::*;
#(
    parameter int LENGTH = 59
) (
    input  logic                                  clk,
    input  logic                                  step,
    input  logic [TRELLIS_STATES-1:0]             decision,
    output logic [TRELLIS_STATES-1:0][LENGTH-1:0] path
);

  localparam int HALF_STATES = TRELLIS_STATES / 2;

  // The six newest bits live in the state index itself, so a path holds
  // older bits only and the decision is exactly the bit that leaves the
  // predecessor state.
  for (genvar s = 0; s < TRELLIS_STATES; s++) begin : g_path
    localparam int PredLow = 2 * (s % HALF_STATES);
    localparam int PredHigh = PredLow + 1;

    always_ff @(posedge clk) begin
      if (step) begin
        path[s] <= decision[s] ? {path[PredHigh][LENGTH-2:0], 1'b1} : {path[PredLow][LENGTH-2:0], 1'b0};
      end
    end
  end

endmodule
