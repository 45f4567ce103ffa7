// One add-compare-select unit with modulo path metrics
module dvr_viterbi_acs #(
    parameter int METRIC_W = 10,
    parameter int BRANCH_W = 7
) (
    input  logic        [METRIC_W-1:0] metric_low,
    input  logic        [METRIC_W-1:0] metric_high,
    input  logic signed [BRANCH_W-1:0] branch_low,
    input  logic signed [BRANCH_W-1:0] branch_high,
    input  logic                       low_only,
    output logic        [METRIC_W-1:0] metric,
    output logic                       decision
);

  logic [METRIC_W-1:0] candidate_low;
  logic [METRIC_W-1:0] candidate_high;
  logic [METRIC_W-1:0] difference;

  // Candidates wrap, so the sign of the difference decides
  assign candidate_low = metric_low + METRIC_W'(branch_low);
  assign candidate_high = metric_high + METRIC_W'(branch_high);
  assign difference = candidate_high - candidate_low;

  // Ties go to the lower predecessor
  assign decision = !low_only && !difference[METRIC_W-1] && (difference != '0);
  assign metric = decision ? candidate_high : candidate_low;

endmodule
