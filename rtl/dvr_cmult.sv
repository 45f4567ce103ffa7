// Pipelined complex multiplier, out = a * b or a * conj(b) per sample.
// Four real products are registered, summed with the rounding constant, then
// shifted right by SHIFT and saturated to OUT_W bits. The sum is rounded half
// up (toward plus infinity), and in_user travels alongside the sample.
module dvr_cmult #(
    parameter int A_W    = 16,
    parameter int B_W    = 16,
    parameter int OUT_W  = 16,
    parameter int SHIFT  = 15,
    parameter int USER_W = 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic                     in_conj,
    input  logic signed [   A_W-1:0] in_a_re,
    input  logic signed [   A_W-1:0] in_a_im,
    input  logic signed [   B_W-1:0] in_b_re,
    input  logic signed [   B_W-1:0] in_b_im,
    input  logic        [USER_W-1:0] in_user,
    output logic                     out_valid,
    output logic signed [ OUT_W-1:0] out_re,
    output logic signed [ OUT_W-1:0] out_im,
    output logic        [USER_W-1:0] out_user
);

  localparam int LATENCY = 4;
  localparam int PROD_W = A_W + B_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int SHIFTED_W = SUM_W - SHIFT;
  localparam logic signed [SUM_W-1:0] ROUND = (SHIFT > 0) ? SUM_W'(1) <<< (SHIFT - 1) : '0;
  localparam logic signed [SHIFTED_W-1:0] OUT_MAX = (SHIFTED_W > OUT_W) ?
      SHIFTED_W'((64'sd1 <<< (OUT_W - 1)) - 1) : '0;
  localparam logic signed [SHIFTED_W-1:0] OUT_MIN = (SHIFTED_W > OUT_W) ?
      SHIFTED_W'(-(64'sd1 <<< (OUT_W - 1))) : '0;

  logic [LATENCY-1:0] valid_pipe;
  logic [USER_W-1:0] user_pipe[LATENCY];

  // Input registers
  logic signed [A_W-1:0] a_re;
  logic signed [A_W-1:0] a_im;
  logic signed [B_W-1:0] b_re;
  logic signed [B_W-1:0] b_im;
  logic conj_1;

  // Products
  logic signed [PROD_W-1:0] re_re;
  logic signed [PROD_W-1:0] im_im;
  logic signed [PROD_W-1:0] re_im;
  logic signed [PROD_W-1:0] im_re;
  logic conj_2;

  // Rounded sums
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  logic signed [SHIFTED_W-1:0] shifted_re;
  logic signed [SHIFTED_W-1:0] shifted_im;

  // Valid and side data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= LATENCY'({valid_pipe, in_valid});
    end
  end

  always_ff @(posedge clk) begin
    user_pipe[0] <= in_user;
    for (int i = 1; i < LATENCY; i++) begin
      user_pipe[i] <= user_pipe[i-1];
    end
  end

  always_ff @(posedge clk) begin
    a_re   <= in_a_re;
    a_im   <= in_a_im;
    b_re   <= in_b_re;
    b_im   <= in_b_im;
    conj_1 <= in_conj;

    re_re  <= a_re * b_re;
    im_im  <= a_im * b_im;
    re_im  <= a_re * b_im;
    im_re  <= a_im * b_re;
    conj_2 <= conj_1;

    if (conj_2) begin
      sum_re <= SUM_W'(re_re) + SUM_W'(im_im) + ROUND;
      sum_im <= SUM_W'(im_re) - SUM_W'(re_im) + ROUND;
    end else begin
      sum_re <= SUM_W'(re_re) - SUM_W'(im_im) + ROUND;
      sum_im <= SUM_W'(im_re) + SUM_W'(re_im) + ROUND;
    end
  end

  // Shift and saturate
  assign shifted_re = SHIFTED_W'(sum_re >>> SHIFT);
  assign shifted_im = SHIFTED_W'(sum_im >>> SHIFT);

  if (SHIFTED_W > OUT_W) begin : g_saturate
    always_ff @(posedge clk) begin
      if (shifted_re > OUT_MAX) begin
        out_re <= OUT_MAX[OUT_W-1:0];
      end else if (shifted_re < OUT_MIN) begin
        out_re <= OUT_MIN[OUT_W-1:0];
      end else begin
        out_re <= shifted_re[OUT_W-1:0];
      end

      if (shifted_im > OUT_MAX) begin
        out_im <= OUT_MAX[OUT_W-1:0];
      end else if (shifted_im < OUT_MIN) begin
        out_im <= OUT_MIN[OUT_W-1:0];
      end else begin
        out_im <= shifted_im[OUT_W-1:0];
      end
    end
  end else begin : g_extend
    always_ff @(posedge clk) begin
      out_re <= OUT_W'(shifted_re);
      out_im <= OUT_W'(shifted_im);
    end
  end

  assign out_valid = valid_pipe[LATENCY-1];
  assign out_user  = user_pipe[LATENCY-1];

endmodule
