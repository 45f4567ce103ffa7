// Unit phasor cos + j sin of a 16-bit angle (2^16 per turn), Q2.15 in 17
// bits, six cycles after the angle. A quarter-wave table of 65 entries gives
// the nearest 1/256 turn, and the remainder of at most 0.0123 rad is turned
// by the first terms of its series, which leave less than 0.02 LSB out. The
// remainder's cosine is 1 - q with q at most 2 LSB, so the joining product
// needs two real multipliers on the 10-bit sine and a shift-add for q.
module dvr_mimo_det_phasor
  import dvr_pkg::*;
(
    input  logic                      clk,
    input  logic        [PHASE_W-1:0] angle,
    output logic signed [       16:0] cosine,
    output logic signed [       16:0] sine
);

  localparam int VALUE_W = 17;
  localparam int STEPS = 64;
  localparam int FINE_W = 8;
  localparam int REST_DROP_W = 2;
  localparam int REST_SIN_W = 10;
  localparam int JOIN_PROD_W = VALUE_W + REST_SIN_W;
  localparam int JOIN_SUM_W = 2 * VALUE_W + 1;

  // 32768 sin(pi/2 i/64), rounded
  localparam logic [VALUE_W-1:0] QUARTER[STEPS+1] = '{
      17'd0,
      17'd804,
      17'd1608,
      17'd2411,
      17'd3212,
      17'd4011,
      17'd4808,
      17'd5602,
      17'd6393,
      17'd7180,
      17'd7962,
      17'd8740,
      17'd9512,
      17'd10279,
      17'd11039,
      17'd11793,
      17'd12540,
      17'd13279,
      17'd14010,
      17'd14733,
      17'd15447,
      17'd16151,
      17'd16846,
      17'd17531,
      17'd18205,
      17'd18868,
      17'd19520,
      17'd20160,
      17'd20788,
      17'd21403,
      17'd22006,
      17'd22595,
      17'd23170,
      17'd23732,
      17'd24279,
      17'd24812,
      17'd25330,
      17'd25833,
      17'd26320,
      17'd26791,
      17'd27246,
      17'd27684,
      17'd28106,
      17'd28511,
      17'd28899,
      17'd29269,
      17'd29622,
      17'd29957,
      17'd30274,
      17'd30572,
      17'd30853,
      17'd31114,
      17'd31357,
      17'd31581,
      17'd31786,
      17'd31972,
      17'd32138,
      17'd32286,
      17'd32413,
      17'd32522,
      17'd32610,
      17'd32679,
      17'd32729,
      17'd32758,
      17'd32768
  };

  // pi 2^16 and pi^2 2^19 / 2^16, for the remainder in angle units
  localparam int SINE_SCALE = 205887;
  localparam int SQUARE_SCALE = 79;

  // Nearest table step and the signed remainder
  logic [1:0] quadrant;
  logic signed [FINE_W-1:0] fine;
  logic [VALUE_W-1:0] coarse_sin;
  logic [VALUE_W-1:0] coarse_cos;

  always_ff @(posedge clk) begin
    logic [6:0] index;
    index = 7'((int'(angle[13:0]) + (1 << (FINE_W - 1))) >> FINE_W);
    quadrant <= angle[15:14];
    fine <= FINE_W'(int'(angle[13:0]) - (int'(index) << FINE_W));
    coarse_sin <= QUARTER[index];
    coarse_cos <= QUARTER[STEPS-int'(index)];
  end

  // Coarse phasor in its quadrant, remainder phasor from its series
  logic signed [VALUE_W-1:0] base_re;
  logic signed [VALUE_W-1:0] base_im;
  logic [REST_DROP_W-1:0] rest_drop;
  logic signed [REST_SIN_W-1:0] rest_sin;

  always_ff @(posedge clk) begin
    logic signed [31:0] scaled;
    logic [15:0] square;
    case (quadrant)
      2'd0: begin
        base_re <= $signed(coarse_cos);
        base_im <= $signed(coarse_sin);
      end
      2'd1: begin
        base_re <= -$signed(coarse_sin);
        base_im <= $signed(coarse_cos);
      end
      2'd2: begin
        base_re <= -$signed(coarse_cos);
        base_im <= -$signed(coarse_sin);
      end
      default: begin
        base_re <= $signed(coarse_sin);
        base_im <= -$signed(coarse_cos);
      end
    endcase
    scaled = 32'(fine) * SINE_SCALE + (1 << 15);
    square = 16'(32'(fine) * 32'(fine));
    rest_drop <= REST_DROP_W'((32'(square) * SQUARE_SCALE + (1 << 18)) >> 19);
    rest_sin  <= REST_SIN_W'(scaled >>> 16);
  end

  // Join the two, (base_re + j base_im)(2^15 - q + j rest_sin) / 2^15, rounded
  // half up and saturated to 17 bits
  logic signed [VALUE_W-1:0] join_re;
  logic signed [VALUE_W-1:0] join_im;
  logic [REST_DROP_W-1:0] join_drop;
  logic signed [JOIN_PROD_W-1:0] im_sin;
  logic signed [JOIN_PROD_W-1:0] re_sin;
  logic signed [JOIN_SUM_W-1:0] sum_re;
  logic signed [JOIN_SUM_W-1:0] sum_im;

  function automatic logic signed [JOIN_SUM_W-1:0] times_drop(
      input logic signed [VALUE_W-1:0] value, input logic [REST_DROP_W-1:0] drop);
    logic signed [JOIN_SUM_W-1:0] wide;
    wide = JOIN_SUM_W'(value);
    return (drop[0] ? wide : '0) + (drop[1] ? wide <<< 1 : '0);
  endfunction

  function automatic logic signed [VALUE_W-1:0] saturate(input logic signed [JOIN_SUM_W-1:0] sum);
    logic signed [JOIN_SUM_W-1:0] shifted;
    logic signed [   VALUE_W-1:0] result;
    shifted = sum >>> 15;
    result  = VALUE_W'(shifted);
    if (shifted > JOIN_SUM_W'((1 << (VALUE_W - 1)) - 1))
      result = VALUE_W'((1 << (VALUE_W - 1)) - 1);
    if (shifted < -JOIN_SUM_W'(1 << (VALUE_W - 1))) result = VALUE_W'(-(1 << (VALUE_W - 1)));
    return result;
  endfunction

  logic signed [VALUE_W-1:0] in_re;
  logic signed [VALUE_W-1:0] in_im;
  logic [REST_DROP_W-1:0] in_drop;
  logic signed [REST_SIN_W-1:0] in_sin;

  always_ff @(posedge clk) begin
    in_re <= base_re;
    in_im <= base_im;
    in_drop <= rest_drop;
    in_sin <= rest_sin;
    im_sin <= JOIN_PROD_W'(in_im * in_sin);
    re_sin <= JOIN_PROD_W'(in_re * in_sin);
    join_re <= in_re;
    join_im <= in_im;
    join_drop <= in_drop;
    sum_re <= (JOIN_SUM_W'(join_re) <<< 15) - times_drop(
        join_re, join_drop
    ) - JOIN_SUM_W'(im_sin) + JOIN_SUM_W'(1 << 14);
    sum_im <= (JOIN_SUM_W'(join_im) <<< 15) - times_drop(
        join_im, join_drop
    ) + JOIN_SUM_W'(re_sin) + JOIN_SUM_W'(1 << 14);
    cosine <= saturate(sum_re);
    sine <= saturate(sum_im);
  end

endmodule
