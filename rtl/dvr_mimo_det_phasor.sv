// Unit phasor cos + j sin of a 16-bit angle (2^16 per turn), Q2.15 in 17
// bits, six cycles after the angle. A quarter-wave table of 65 entries gives
// the nearest 1/256 turn, and the remainder of at most 0.0123 rad is turned
// by the first terms of its series, which leave less than 0.02 LSB out.
module dvr_mimo_det_phasor
  import dvr_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic        [PHASE_W-1:0] angle,
    output logic signed [       16:0] cosine,
    output logic signed [       16:0] sine
);

  localparam int VALUE_W = 17;
  localparam int STEPS = 64;
  localparam int FINE_W = 8;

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
  logic signed [VALUE_W-1:0] rest_re;
  logic signed [VALUE_W-1:0] rest_im;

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
    rest_re <= VALUE_W'(1 << 15) - VALUE_W'((32'(square) * SQUARE_SCALE + (1 << 18)) >> 19);
    rest_im <= VALUE_W'(scaled >>> 16);
  end

  /* verilator lint_off UNUSEDSIGNAL */  // no side data
  logic product_valid;
  logic [0:0] product_user;
  /* verilator lint_on UNUSEDSIGNAL */

  dvr_cmult #(
      .A_W(VALUE_W),
      .B_W(VALUE_W),
      .OUT_W(VALUE_W),
      .SHIFT(15),
      .USER_W(1)
  ) u_combine (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b1),
      .in_conj(1'b0),
      .in_a_re(base_re),
      .in_a_im(base_im),
      .in_b_re(rest_re),
      .in_b_im(rest_im),
      .in_user(1'b0),
      .out_valid(product_valid),
      .out_re(cosine),
      .out_im(sine),
      .out_user(product_user)
  );

endmodule
