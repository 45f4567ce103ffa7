// Noise variance of the chest. After the sum pass the T1 - T2 and T1 + T2
// powers are first turned into phase-aligned sums, which take out the common
// phase that the residual coarse CFO leaves between T1 and T2. The aligned
// difference sum is then scaled to the noise variance per bin, once for the
// legacy pass and again with the exponent step for the estimate pass. The
// variance leaves as a 16-bit mantissa with an exponent, so it keeps the
// precision of the sum at any SNR.
module dvr_chest_noise
  import dvr_pkg::*;
#(
    parameter int SUM_W = 42
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      align_start,
    input  logic        [  SUM_W-1:0] in_diff,
    input  logic        [  SUM_W-1:0] in_add,
    input  logic signed [  SUM_W-1:0] in_cross,
    output logic                      align_valid,
    output logic        [         15:0] mult_a,
    output logic        [         15:0] mult_b,
    input  logic        [         31:0] mult_product,
    output logic        [  SUM_W-1:0] out_diff,
    output logic        [  SUM_W-1:0] out_add,
    input  logic                      in_valid,
    input  logic        [  SUM_W-1:0] in_sum,
    input  logic        [        2:0] in_chains,
    input  logic signed [        4:0] in_step,
    output logic                      out_valid,
    output noise_t                    out_noise
);

  localparam int PART_SUM_W = SUM_W + 3;
  localparam int NORM_W = 32;
  localparam int PART_W = NORM_W / 2;
  localparam int SHIFT_W = $clog2(PART_SUM_W);
  localparam int RADICAND_W = 2 * NORM_W;
  localparam int ROOT_W = NORM_W;
  localparam int REM_W = ROOT_W + 3;
  localparam int MAG_W = ROOT_W + 16;
  localparam int SQUARE_STEPS = 6;
  localparam int ROOT_STEPS = ROOT_W / 2;

  typedef enum logic [2:0] {
    AL_IDLE,
    AL_SCALE,
    AL_SHIFT,
    AL_SQUARE,
    AL_ROOT,
    AL_DONE
  } align_state_e;

  // With P = S - D and Q = 4 x cross, the aligned sums are S + D -/+ |P + jQ|
  align_state_e align_state;
  logic [PART_SUM_W-1:0] real_mag;
  logic [PART_SUM_W-1:0] imag_mag;
  logic [SUM_W:0] total;
  logic [SHIFT_W-1:0] norm_shift;
  logic [SHIFT_W-1:0] top_bit;
  logic [NORM_W-1:0] real_part;
  logic [NORM_W-1:0] imag_part;
  logic [2:0] square_step;
  logic [3:0] root_step;
  logic product_valid;
  logic [2*PART_W-1:0] product;
  logic [5:0] product_shift;
  logic [RADICAND_W-1:0] radicand;
  logic [ROOT_W-1:0] root;
  logic [REM_W-1:0] remainder;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      align_state <= AL_IDLE;
    end else if (align_start) begin
      align_state <= AL_SCALE;
    end else begin
      case (align_state)
        AL_SCALE:  align_state <= AL_SHIFT;
        AL_SHIFT:  align_state <= AL_SQUARE;
        AL_SQUARE: if (!product_valid && square_step == 3'(SQUARE_STEPS)) align_state <= AL_ROOT;
        AL_ROOT:   if (root_step == 4'(ROOT_STEPS - 1)) align_state <= AL_DONE;
        AL_DONE:   align_state <= AL_IDLE;
        default:   align_state <= AL_IDLE;
      endcase
    end
  end

  // Magnitudes of P and Q
  logic signed [PART_SUM_W-1:0] real_signed;
  logic signed [PART_SUM_W-1:0] imag_signed;

  assign real_signed = PART_SUM_W'(in_add) - PART_SUM_W'(in_diff);
  assign imag_signed = PART_SUM_W'(in_cross) <<< 2;

  always_ff @(posedge clk) begin
    if (align_start) begin
      real_mag <= real_signed < 0 ? PART_SUM_W'(-real_signed) : PART_SUM_W'(real_signed);
      imag_mag <= imag_signed < 0 ? PART_SUM_W'(-imag_signed) : PART_SUM_W'(imag_signed);
      total <= (SUM_W + 1)'(in_add) + (SUM_W + 1)'(in_diff);
    end
  end

  // Scale both parts to at most 2^31, rounding half up
  always_comb begin
    top_bit = '0;
    for (int i = 0; i < PART_SUM_W; i++) if (real_mag[i] || imag_mag[i]) top_bit = SHIFT_W'(i + 1);
  end

  always_ff @(posedge clk) begin
    if (align_state == AL_SCALE) begin
      norm_shift <= top_bit > SHIFT_W'(NORM_W - 1) ? top_bit - SHIFT_W'(NORM_W - 1) : '0;
    end
    if (align_state == AL_SHIFT) begin
      logic [PART_SUM_W-1:0] half;
      half = norm_shift == '0 ? '0 : PART_SUM_W'(1) << (norm_shift - 1'b1);
      real_part <= NORM_W'((real_mag + half) >> norm_shift);
      imag_part <= NORM_W'((imag_mag + half) >> norm_shift);
    end
  end

  // P^2 + Q^2 from 16-bit halves, one product per cycle
  logic [PART_W-1:0] factor_a;
  logic [PART_W-1:0] factor_b;
  logic [NORM_W-1:0] square_part;

  always_comb begin
    square_part = square_step < 3'd3 ? real_part : imag_part;
    case (square_step)
      3'd0, 3'd3: begin
        factor_a = square_part[NORM_W-1:PART_W];
        factor_b = square_part[NORM_W-1:PART_W];
      end
      3'd1, 3'd4: begin
        factor_a = square_part[NORM_W-1:PART_W];
        factor_b = square_part[PART_W-1:0];
      end
      default: begin
        factor_a = square_part[PART_W-1:0];
        factor_b = square_part[PART_W-1:0];
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || align_state != AL_SQUARE) begin
      square_step   <= '0;
      product_valid <= 1'b0;
    end else begin
      product_valid <= square_step != 3'(SQUARE_STEPS);
      if (square_step != 3'(SQUARE_STEPS)) square_step <= square_step + 1'b1;
    end
  end

  assign product = mult_product;

  always_ff @(posedge clk) begin
    case (square_step)
      3'd0, 3'd3: product_shift <= 6'(2 * PART_W);
      3'd1, 3'd4: product_shift <= 6'(PART_W + 1);
      default: product_shift <= '0;
    endcase
  end

  // Square root, two result bits per cycle, restoring
  always_ff @(posedge clk) begin
    if (align_state == AL_SHIFT) begin
      radicand <= '0;
    end else if (align_state == AL_SQUARE && product_valid) begin
      radicand <= radicand + (RADICAND_W'(product) << product_shift);
    end else if (align_state == AL_ROOT) begin
      logic [ROOT_W-1:0] root_next;
      logic [ REM_W-1:0] rem_next;
      logic [ REM_W-1:0] trial;
      root_next = root;
      rem_next  = remainder;
      for (int k = 0; k < 2; k++) begin
        rem_next = {rem_next[REM_W-3:0], radicand[RADICAND_W-1-2*k-:2]};
        trial = REM_W'({root_next, 2'b01});
        if (rem_next >= trial) begin
          rem_next  = rem_next - trial;
          root_next = {root_next[ROOT_W-2:0], 1'b1};
        end else begin
          root_next = {root_next[ROOT_W-2:0], 1'b0};
        end
      end
      root <= root_next;
      remainder <= rem_next;
      radicand <= radicand << 4;
    end
    if (align_state == AL_SQUARE) begin
      root <= '0;
      remainder <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || align_state != AL_ROOT) root_step <= '0;
    else root_step <= root_step + 1'b1;
  end

  // Round the root to nearest and form S + D -/+ |P + jQ|
  always_ff @(posedge clk) begin
    if (align_state == AL_DONE) begin
      logic [MAG_W-1:0] magnitude;
      logic [MAG_W-1:0] low;
      logic [MAG_W-1:0] high;
      magnitude = MAG_W'(root) + MAG_W'(remainder > REM_W'(root));
      magnitude = magnitude << norm_shift;
      low = MAG_W'(total) > magnitude ? MAG_W'(total) - magnitude : '0;
      high = MAG_W'(total) + magnitude;
      out_diff <= low > MAG_W'({SUM_W{1'b1}}) ? '1 : SUM_W'(low);
      out_add  <= high > MAG_W'({SUM_W{1'b1}}) ? '1 : SUM_W'(high);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) align_valid <= 1'b0;
    else align_valid <= align_state == AL_DONE && !align_start;
  end

  localparam int MANT_W = 16;
  localparam int LEAD_W = $clog2(SUM_W);
  localparam int TOTAL_W = 8;
  localparam int PRODUCT_W = 2 * MANT_W;
  // The mantissa is the top half of m x R, which puts the exponent at 20 - t
  localparam int EXP_OFFSET = PRODUCT_W - MANT_W + 4;
  // Largest exponent sent, which keeps the variance under 2^28 squared LSBs
  localparam int EXP_MAX = 12;

  // 2^Q / (3328 x chains), one 16-bit mantissa per chain count, since the
  // aligned sum counts the difference power twice
  function automatic logic [MANT_W-1:0] recip_mant(input logic [2:0] chains);
    case (chains)
      3'd3: return MANT_W'(53773);
      default: return MANT_W'(40330);
    endcase
  endfunction

  function automatic int recip_shift(input logic [2:0] chains);
    case (chains)
      3'd2: return 28;
      3'd3, 3'd4: return 29;
      default: return 27;
    endcase
  endfunction

  // Normalize to a 16-bit mantissa, truncating
  logic [LEAD_W-1:0] lead;
  logic [MANT_W-1:0] shifted;
  logic [1:0] valid_pipe;
  logic [MANT_W-1:0] mant_q;
  logic [MANT_W-1:0] recip_q;
  logic signed [TOTAL_W-1:0] exp_q;

  // Both products of this block go through the first power lane of chain 0,
  // which registers them, so they come back on the next cycle
  assign mult_a = align_state == AL_SQUARE ? factor_a : mant_q;
  assign mult_b = align_state == AL_SQUARE ? factor_b : recip_q;

  always_comb begin
    lead = '0;
    for (int i = 0; i < SUM_W; i++) if (in_sum[i]) lead = LEAD_W'(i);
    if (lead >= LEAD_W'(MANT_W - 1)) shifted = MANT_W'(in_sum >> (lead - LEAD_W'(MANT_W - 1)));
    else shifted = MANT_W'(in_sum << (LEAD_W'(MANT_W - 1) - lead));
  end

  // Exponent 20 - t with t = Q + 2 e - r and r = lead - 15
  always_ff @(posedge clk) begin
    if (in_valid) begin
      mant_q <= shifted;
      recip_q <= recip_mant(in_chains);
      exp_q <= TOTAL_W'(EXP_OFFSET - MANT_W + 1) + TOTAL_W'(lead) - TOTAL_W'(recip_shift(
          in_chains
      )) - TOTAL_W'(2 * in_step);
    end
  end

  // Multiply
  logic [PRODUCT_W-1:0] product_q;
  logic signed [TOTAL_W-1:0] exp_q2;

  assign product_q = mult_product;

  always_ff @(posedge clk) begin
    exp_q2 <= exp_q;
  end

  // Top half of the product rounded half up, which cannot carry out since
  // m x R stays under 2^32 - 2^15. Above EXP_MAX we saturate.
  logic [MANT_W-1:0] rounded;

  assign rounded = MANT_W'((product_q + (PRODUCT_W'(1) << (MANT_W - 1))) >> MANT_W);

  always_ff @(posedge clk) begin
    if (exp_q2 > TOTAL_W'(EXP_MAX)) begin
      out_noise.exponent <= NOISE_EXP_W'(EXP_MAX);
      out_noise.mantissa <= '1;
    end else begin
      out_noise.exponent <= NOISE_EXP_W'(exp_q2);
      out_noise.mantissa <= rounded;
    end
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
