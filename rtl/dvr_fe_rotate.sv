// Derotation of every chain by the NCO's cosine and sine. A set and its
// cosine and sine hold still for three cycles, so each complex multiplier
// takes two chains in the first two of them. The products are rounded and
// saturated per chain, and the whole set leaves in one cycle, four cycles
// after it came in.
module dvr_fe_rotate
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         in_valid,
    input  sample_t     [NUM_CHAINS-1:0] in_data,
    input  logic signed [          15:0] cosine,
    input  logic signed [          15:0] sine,
    output logic                         out_valid,
    output sample_t     [NUM_CHAINS-1:0] out_data
);

  localparam int GROUP = 2;
  localparam int MULTS = (NUM_CHAINS + GROUP - 1) / GROUP;
  localparam int TRIG_W = 16;
  localparam int SHIFT = 15;
  localparam int PROD_W = SAMPLE_W + TRIG_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int SHIFTED_W = SUM_W - SHIFT;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1) <<< (SHIFT - 1);
  localparam logic signed [SHIFTED_W-1:0] SAMPLE_MAX = SHIFTED_W'((1 <<< (SAMPLE_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] SAMPLE_MIN = -SHIFTED_W'(1 <<< (SAMPLE_W - 1));

  function automatic logic signed [SAMPLE_W-1:0] clip(input logic signed [SUM_W-1:0] sum);
    logic signed [SHIFTED_W-1:0] shifted;
    shifted = SHIFTED_W'(sum >>> SHIFT);
    if (shifted > SAMPLE_MAX) return SAMPLE_MAX[SAMPLE_W-1:0];
    if (shifted < SAMPLE_MIN) return SAMPLE_MIN[SAMPLE_W-1:0];
    return shifted[SAMPLE_W-1:0];
  endfunction

  // Member g of every group is in the multiplier in the cycle member[g] is high
  logic [GROUP-1:0] member;
  logic [GROUP-1:0] product_member;
  logic [GROUP-1:0] sum_member;
  logic [GROUP-1:1] member_next;

  assign member = {member_next, in_valid};

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      member_next <= '0;
      product_member <= '0;
      sum_member <= '0;
      out_valid <= 1'b0;
    end else begin
      member_next <= member[GROUP-2:0];
      product_member <= member;
      sum_member <= product_member;
      out_valid <= sum_member[GROUP-1];
    end
  end

  for (genvar m = 0; m < MULTS; m++) begin : g_mult
    sample_t operand;
    logic signed [PROD_W-1:0] re_cos;
    logic signed [PROD_W-1:0] im_sin;
    logic signed [PROD_W-1:0] im_cos;
    logic signed [PROD_W-1:0] re_sin;
    logic signed [SUM_W-1:0] sum_re;
    logic signed [SUM_W-1:0] sum_im;

    // Chain of the member in turn
    always_comb begin
      operand = in_data[m*GROUP];
      for (int g = 1; g < GROUP; g++) begin
        if (member[g] && m * GROUP + g < NUM_CHAINS) operand = in_data[m*GROUP+g];
      end
    end

    // x exp(-j phase) = (re C + im S) + j (im C - re S)
    always_ff @(posedge clk) begin
      if (|member) begin
        re_cos <= operand.re * cosine;
        im_sin <= operand.im * sine;
        im_cos <= operand.im * cosine;
        re_sin <= operand.re * sine;
      end
      if (|product_member) begin
        sum_re <= SUM_W'(re_cos) + SUM_W'(im_sin) + ROUND;
        sum_im <= SUM_W'(im_cos) - SUM_W'(re_sin) + ROUND;
      end
    end

    for (genvar g = 0; g < GROUP; g++) begin : g_member
      if (m * GROUP + g < NUM_CHAINS) begin : g_chain
        always_ff @(posedge clk) begin
          if (sum_member[g]) begin
            out_data[m*GROUP+g].re <= clip(sum_re);
            out_data[m*GROUP+g].im <= clip(sum_im);
          end
        end
      end
    end
  end

endmodule
