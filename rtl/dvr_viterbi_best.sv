// Pipelined search for the best path metric, carrying that path's oldest bit
module dvr_viterbi_best
  import dvr_pkg::*;
#(
    parameter int METRIC_W = 10
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    in_valid,
    input  logic [         TAG_W-1:0]               in_tag,
    input  logic [TRELLIS_STATES-1:0][METRIC_W-1:0] metric,
    input  logic [TRELLIS_STATES-1:0]               oldest,
    output logic                                    out_valid,
    output logic [         TAG_W-1:0]               out_tag,
    output logic                                    out_bit
);

  localparam int STAGES = 3;

  typedef struct packed {
    logic [METRIC_W-1:0] metric;
    logic                bit_value;
  } node_t;

  // Right wins only when strictly larger, so ties keep the lower state
  function automatic logic right_wins(input logic [METRIC_W-1:0] left,
                                      input logic [METRIC_W-1:0] right);
    logic [METRIC_W-1:0] difference;
    difference = right - left;
    return !difference[METRIC_W-1] && (difference != '0);
  endfunction

  function automatic node_t pick(input node_t left, input node_t right);
    return right_wins(left.metric, right.metric) ? right : left;
  endfunction

  node_t level0[TRELLIS_STATES];
  node_t level1[TRELLIS_STATES/2];
  node_t level2[TRELLIS_STATES/4];
  node_t stage1_q[TRELLIS_STATES/4];
  node_t level3[TRELLIS_STATES/8];
  node_t level4[TRELLIS_STATES/16];
  node_t stage2_q[TRELLIS_STATES/16];
  node_t level5[TRELLIS_STATES/32];
  logic level6_bit;
  logic stage3_bit;
  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0][TAG_W-1:0] tag_q;

  // Levels 1 and 2
  always_comb begin
    for (int i = 0; i < TRELLIS_STATES; i++)
    level0[i] = '{metric: metric[i], bit_value: oldest[i]};
    for (int i = 0; i < TRELLIS_STATES / 2; i++) level1[i] = pick(level0[2*i], level0[2*i+1]);
    for (int i = 0; i < TRELLIS_STATES / 4; i++) level2[i] = pick(level1[2*i], level1[2*i+1]);
  end

  // Levels 3 and 4
  always_comb begin
    for (int i = 0; i < TRELLIS_STATES / 8; i++) level3[i] = pick(stage1_q[2*i], stage1_q[2*i+1]);
    for (int i = 0; i < TRELLIS_STATES / 16; i++) level4[i] = pick(level3[2*i], level3[2*i+1]);
  end

  // Levels 5 and 6
  always_comb begin
    for (int i = 0; i < TRELLIS_STATES / 32; i++) level5[i] = pick(stage2_q[2*i], stage2_q[2*i+1]);
    level6_bit = right_wins(level5[0].metric, level5[1].metric) ? level5[1].bit_value :
        level5[0].bit_value;
  end

  always_ff @(posedge clk) begin
    stage1_q   <= level2;
    stage2_q   <= level4;
    stage3_bit <= level6_bit;
    tag_q      <= {tag_q[STAGES-2:0], in_tag};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[STAGES-2:0], in_valid};
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_tag   = tag_q[STAGES-1];
  assign out_bit   = stage3_bit;

endmodule
