// W8 twiddles by swap, negation and a shift-add multiply by 1/sqrt(2).
// The power m of W8 comes from three bits of the stream position. Odd powers
// go through the constant multiply, even ones pass at the same latency, and
// every result is rounded half up to OUT_FRAC fraction bits.
module dvr_fft_rotate_w8 #(
    parameter int IN_W = 15,
    parameter int IN_FRAC = 0,
    parameter int OUT_W = 18,
    parameter int OUT_FRAC = 3,
    parameter int ENABLE_BIT = 3,
    parameter int LOW_BIT = 5,
    parameter int HIGH_BIT = 4
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    enable,
    input  logic                    in_valid,
    input  logic signed [ IN_W-1:0] in_re,
    input  logic signed [ IN_W-1:0] in_im,
    output logic                    out_valid,
    output logic signed [OUT_W-1:0] out_re,
    output logic signed [OUT_W-1:0] out_im
);

  // 1/sqrt(2) ~ 1 - 2^-2 - 2^-4 + 2^-6 + 2^-8 + 2^-14 + 2^-16, off by 7.6e-7
  localparam int COEF_FRAC = 16;
  localparam int PRE_W = IN_W + 1;
  localparam int SUM_W = PRE_W + COEF_FRAC + 2;
  localparam int SHIFT = COEF_FRAC + IN_FRAC - OUT_FRAC;
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (SHIFT - 1);
  localparam int STAGES = 4;

  logic [5:0] position;
  logic [1:0] power;
  logic [STAGES-1:0] valid;

  assign power = position[ENABLE_BIT] ? {position[HIGH_BIT], position[LOW_BIT]} : 2'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position <= '0;
      valid <= '0;
    end else if (enable) begin
      if (in_valid) position <= position + 1'b1;
      valid <= {valid[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid[STAGES-1];

  // Pre-add and swap
  logic signed [PRE_W-1:0] a;
  logic signed [PRE_W-1:0] b;
  logic signed [PRE_W-1:0] u_re;
  logic signed [PRE_W-1:0] u_im;
  logic scale;

  assign a = PRE_W'(in_re);
  assign b = PRE_W'(in_im);

  always_ff @(posedge clk) begin
    if (enable) begin
      scale <= power[0];
      case (power)
        2'd0: begin
          u_re <= a;
          u_im <= b;
        end
        2'd1: begin
          u_re <= a + b;
          u_im <= b - a;
        end
        2'd2: begin
          u_re <= b;
          u_im <= -a;
        end
        default: begin
          u_re <= b - a;
          u_im <= -(a + b);
        end
      endcase
    end
  end

  // Partial sums of the shifted terms, rounding offset included
  logic signed [SUM_W-1:0] x_re;
  logic signed [SUM_W-1:0] x_im;
  logic signed [SUM_W-1:0] p_re [4];
  logic signed [SUM_W-1:0] p_im [4];

  assign x_re = SUM_W'(u_re);
  assign x_im = SUM_W'(u_im);

  function automatic logic signed [SUM_W-1:0] partial(input logic signed [SUM_W-1:0] x,
                                                      input logic scale_on, input int group);
    logic signed [SUM_W-1:0] result;
    if (!scale_on) begin
      case (group)
        0: result = x <<< COEF_FRAC;
        3: result = HALF;
        default: result = '0;
      endcase
    end else begin
      case (group)
        0: result = (x <<< 16) - (x <<< 14);
        1: result = (x <<< 10) - (x <<< 12);
        2: result = (x <<< 8) + (x <<< 2);
        default: result = x + HALF;
      endcase
    end
    return result;
  endfunction

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int group = 0; group < 4; group++) begin
        p_re[group] <= partial(x_re, scale, group);
        p_im[group] <= partial(x_im, scale, group);
      end
    end
  end

  // Adder tree
  logic signed [SUM_W-1:0] q_re[2];
  logic signed [SUM_W-1:0] q_im[2];
  /* verilator lint_off UNUSEDSIGNAL */  // rounded-off fraction and sign copies
  logic signed [SUM_W-1:0] total_re;
  logic signed [SUM_W-1:0] total_im;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (enable) begin
      q_re[0] <= p_re[0] + p_re[1];
      q_re[1] <= p_re[2] + p_re[3];
      q_im[0] <= p_im[0] + p_im[1];
      q_im[1] <= p_im[2] + p_im[3];
    end
  end

  assign total_re = q_re[0] + q_re[1];
  assign total_im = q_im[0] + q_im[1];

  always_ff @(posedge clk) begin
    if (enable) begin
      out_re <= total_re[SHIFT+:OUT_W];
      out_im <= total_im[SHIFT+:OUT_W];
    end
  end

endmodule
