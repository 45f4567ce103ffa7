// 1-bit matched filter against the long-training body. The signs of the last 64
// derotated samples of every chain are correlated with the sign pattern of the
// body by counting sign disagreements, and the magnitudes of the chains'
// correlations are summed. One output per sample set, for the position of the
// oldest sample in the span.
module dvr_sync_mf
  import dvr_pkg::*;
  import dvr_sync_ltf_pkg::*;
#(
    parameter  int NUM_CHAINS = 4,
    localparam int MF_W       = 14
) (
    input logic clk,
    input logic rst_n,

    input logic                     enable,
    input logic    [NUM_CHAINS-1:0] chain_mask,
    input logic                     in_valid,
    input sample_t [NUM_CHAINS-1:0] in_data,
    input logic    [          31:0] in_index,

    output logic            out_valid,
    output logic [    31:0] out_position,
    output logic [MF_W-1:0] out_value
);

  localparam int PARTS = 1;
  localparam int PART_LEN = FFT_SIZE / PARTS;
  localparam int COUNT_W = $clog2(PART_LEN + 1);
  localparam int TERM_W = COUNT_W + 2;
  localparam int MAG_W = TERM_W + 4;

  logic [NUM_CHAINS-1:0][FFT_SIZE-1:0] sign_re;
  logic [NUM_CHAINS-1:0][FFT_SIZE-1:0] sign_im;
  logic [31:0] index0;
  logic [2:0] stage_valid;

  // Sign history, bit n holds the sample at position + n
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        sign_re[c] <= {in_data[c].re[SAMPLE_W-1], sign_re[c][FFT_SIZE-1:1]};
        sign_im[c] <= {in_data[c].im[SAMPLE_W-1], sign_im[c][FFT_SIZE-1:1]};
      end
      index0 <= in_index - 32'(FFT_SIZE - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) stage_valid <= '0;
    else stage_valid <= {stage_valid[1:0], in_valid};
  end

  function automatic logic [COUNT_W-1:0] popcount(input logic [PART_LEN-1:0] bits);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int i = 0; i < PART_LEN; i++) total = total + COUNT_W'(bits[i]);
    return total;
  endfunction

  // Stage 1: sign agreement counts per part
  logic [NUM_CHAINS-1:0][PARTS-1:0][COUNT_W-1:0] miss_rr;
  logic [NUM_CHAINS-1:0][PARTS-1:0][COUNT_W-1:0] miss_ii;
  logic [NUM_CHAINS-1:0][PARTS-1:0][COUNT_W-1:0] miss_ir;
  logic [NUM_CHAINS-1:0][PARTS-1:0][COUNT_W-1:0] miss_ri;
  logic [31:0] index1;

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        for (int q = 0; q < PARTS; q++) begin
          miss_rr[c][q] <= popcount(
              (sign_re[c][q*PART_LEN+:PART_LEN] ^ LTF_SIGN_RE[q*PART_LEN+:PART_LEN]) &
                                    LTF_MASK_RE[q*PART_LEN+:PART_LEN]
          );
          miss_ii[c][q] <= popcount(
              (sign_im[c][q*PART_LEN+:PART_LEN] ^ LTF_SIGN_IM[q*PART_LEN+:PART_LEN]) &
                                    LTF_MASK_IM[q*PART_LEN+:PART_LEN]
          );
          miss_ir[c][q] <= popcount(
              (sign_im[c][q*PART_LEN+:PART_LEN] ^ LTF_SIGN_RE[q*PART_LEN+:PART_LEN]) &
                                    LTF_MASK_RE[q*PART_LEN+:PART_LEN]
          );
          miss_ri[c][q] <= popcount(
              (sign_re[c][q*PART_LEN+:PART_LEN] ^ LTF_SIGN_IM[q*PART_LEN+:PART_LEN]) &
                                    LTF_MASK_IM[q*PART_LEN+:PART_LEN]
          );
        end
      end
      index1 <= index0;
    end
  end

  // Stage 2: part correlation and its magnitude, scaled by 8
  logic [NUM_CHAINS-1:0][PARTS-1:0][MAG_W-1:0] magnitude2;
  logic [31:0] index2;

  function automatic logic [MAG_W-1:0] magnitude(input logic signed [TERM_W-1:0] re,
                                                 input logic signed [TERM_W-1:0] im);
    logic [TERM_W-1:0] size_re;
    logic [TERM_W-1:0] size_im;
    logic [ MAG_W-1:0] major;
    logic [ MAG_W-1:0] minor;
    logic [ MAG_W-1:0] blend;
    size_re = (re < 0) ? TERM_W'(-re) : TERM_W'(re);
    size_im = (im < 0) ? TERM_W'(-im) : TERM_W'(im);
    major   = MAG_W'((size_re > size_im) ? size_re : size_im);
    minor   = MAG_W'((size_re > size_im) ? size_im : size_re);
    blend   = 7 * major + 4 * minor;
    return (blend > 8 * major) ? blend : 8 * major;
  endfunction

  function automatic logic signed [TERM_W-1:0] term(input logic [PART_LEN-1:0] mask,
                                                    input logic [COUNT_W-1:0] misses);
    return TERM_W'(popcount(mask)) - TERM_W'({misses, 1'b0});
  endfunction

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        for (int q = 0; q < PARTS; q++) begin
          magnitude2[c][q] <= chain_mask[c] ? magnitude(
              term(
                  LTF_MASK_RE[q*PART_LEN+:PART_LEN], miss_rr[c][q]
              ) + term(
                  LTF_MASK_IM[q*PART_LEN+:PART_LEN], miss_ii[c][q]
              ),
              term(
                  LTF_MASK_RE[q*PART_LEN+:PART_LEN], miss_ir[c][q]
              ) - term(
                  LTF_MASK_IM[q*PART_LEN+:PART_LEN], miss_ri[c][q])
          ) : '0;
        end
      end
      index2 <= index1;
    end
  end

  // Stage 3: sum over parts and chains
  logic [MF_W-1:0] total2;

  always_comb begin
    total2 = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      for (int q = 0; q < PARTS; q++) total2 = total2 + MF_W'(magnitude2[c][q]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) out_valid <= 1'b0;
    else out_valid <= stage_valid[2];
  end

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      out_position <= index2;
      out_value <= total2;
    end
  end

endmodule
