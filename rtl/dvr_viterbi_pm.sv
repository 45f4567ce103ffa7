// Branch metrics, 64 ACS units and the path metric registers
module dvr_viterbi_pm
  import dvr_pkg::*;
#(
    parameter int METRIC_W = 10
) (
    input  logic                                           clk,
    input  logic                                           step,
    input  logic                                           first,
    input  logic                                           low_only,
    input  logic signed [               1:0][   LLR_W-1:0] llr,
    output logic        [TRELLIS_STATES-1:0]               decision,
    output logic        [TRELLIS_STATES-1:0][METRIC_W-1:0] metric
);

  localparam int BRANCH_W = LLR_W + 2;
  localparam int HALF_STATES = TRELLIS_STATES / 2;

  // Coded bits {A, B} for input bit and predecessor state
  function automatic logic [1:0] coded_bits(input int bit_in, input int state);
    logic [CODE_K-1:0] register;
    register = CODE_K'((bit_in << (CODE_K - 1)) | state);
    return {^(register & CODE_G0), ^(register & CODE_G1)};
  endfunction

  logic signed [BRANCH_W-1:0] llr_a;
  logic signed [BRANCH_W-1:0] llr_b;
  logic signed [BRANCH_W-1:0] branch[4];
  logic [TRELLIS_STATES-1:0][METRIC_W-1:0] metric_next;
  logic [TRELLIS_STATES-1:0][METRIC_W-1:0] metric_in;

  // Branch metrics indexed by {A, B}, plus LLR where the bit is 1
  assign llr_a = BRANCH_W'($signed(llr[0]));
  assign llr_b = BRANCH_W'($signed(llr[1]));
  assign branch[0] = -llr_a - llr_b;
  assign branch[1] = -llr_a + llr_b;
  assign branch[2] = llr_a - llr_b;
  assign branch[3] = llr_a + llr_b;

  // A block starts from zero metrics, and the first six steps keep the
  // lower predecessor, which is the only reachable one from state 0.
  assign metric_in = first ? '0 : metric;

  for (genvar s = 0; s < TRELLIS_STATES; s++) begin : g_acs
    localparam int BitIn = s / HALF_STATES;
    localparam int PredLow = 2 * (s % HALF_STATES);
    localparam int PredHigh = PredLow + 1;
    localparam logic [1:0] CodedLow = coded_bits(BitIn, PredLow);
    localparam logic [1:0] CodedHigh = coded_bits(BitIn, PredHigh);

    dvr_viterbi_acs #(
        .METRIC_W(METRIC_W),
        .BRANCH_W(BRANCH_W)
    ) u_acs (
        .metric_low (metric_in[PredLow]),
        .metric_high(metric_in[PredHigh]),
        .branch_low (branch[CodedLow]),
        .branch_high(branch[CodedHigh]),
        .low_only   (low_only),
        .metric     (metric_next[s]),
        .decision   (decision[s])
    );
  end

  always_ff @(posedge clk) begin
    if (step) metric <= metric_next;
  end

endmodule
