// Noise variance from the summed T1 - T2 power, normalized by chain count and exponent step
module dvr_chest_noise
  import dvr_pkg::*;
#(
    parameter int SUM_W = 42
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic        [  SUM_W-1:0] in_sum,
    input  logic        [        2:0] in_chains,
    input  logic signed [        4:0] in_step,
    output logic                      out_valid,
    output logic        [NOISE_W-1:0] out_noise
);

  localparam int MANT_W = 16;
  localparam int LEAD_W = $clog2(SUM_W);
  localparam int TOTAL_W = 8;
  localparam int WIDE_W = 64;

  // 2^Q / (1664 x chains), one 16-bit mantissa per chain count
  function automatic logic [MANT_W-1:0] recip_mant(input logic [2:0] chains);
    case (chains)
      3'd3: return MANT_W'(53773);
      default: return MANT_W'(40330);
    endcase
  endfunction

  function automatic int recip_shift(input logic [2:0] chains);
    case (chains)
      3'd2: return 27;
      3'd3, 3'd4: return 28;
      default: return 26;
    endcase
  endfunction

  // Normalize to a 16-bit mantissa, truncating
  logic [LEAD_W-1:0] lead;
  logic [MANT_W-1:0] shifted;
  logic [1:0] valid_pipe;
  logic [MANT_W-1:0] mant_q;
  logic [MANT_W-1:0] recip_q;
  logic signed [TOTAL_W-1:0] total_q;

  always_comb begin
    lead = '0;
    for (int i = 0; i < SUM_W; i++) if (in_sum[i]) lead = LEAD_W'(i);
    shifted = MANT_W'((lead >= LEAD_W'(MANT_W - 1)) ? in_sum >> (lead - LEAD_W'(MANT_W - 1)) : in_sum);
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mant_q <= shifted;
      recip_q <= recip_mant(in_chains);
      total_q <= TOTAL_W'(recip_shift(
          in_chains
      )) + TOTAL_W'(2 * in_step) -
          ((lead >= LEAD_W'(MANT_W - 1)) ? TOTAL_W'(lead) - TOTAL_W'(MANT_W - 1) : '0);
    end
  end

  // Multiply
  logic [2*MANT_W-1:0] product_q;
  logic signed [TOTAL_W-1:0] total_q2;

  always_ff @(posedge clk) begin
    product_q <= mant_q * recip_q;
    total_q2  <= total_q;
  end

  // Shift with rounding half up, saturate
  logic [WIDE_W-1:0] scaled;

  always_comb begin
    if (total_q2 > 0) begin
      scaled = (WIDE_W'(product_q) + (WIDE_W'(1) << (total_q2 - 1))) >> total_q2;
    end else begin
      scaled = WIDE_W'(product_q) << (-total_q2);
    end
  end

  always_ff @(posedge clk) begin
    out_noise <= scaled > WIDE_W'({NOISE_W{1'b1}}) ? '1 : scaled[NOISE_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[0], in_valid};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= valid_pipe[1];
  end

endmodule
