// Turns the finished QR steps into coefficient rows. Per row we form the
// MSE, the unbiasing gain and the SINR from the pivot norm, its 1/sqrt and
// the noise variance, scale the filter and cancellation terms by the gain,
// and write the row at its detection step.
module dvr_mimo_prep_row
  import dvr_pkg::*;
  import dvr_mimo_prep_pkg::*;
#(
    parameter int NUM_CHAINS  = MAX_CHAINS,
    parameter int NUM_STREAMS = MAX_STREAMS,
    parameter int ROW_ADDR_W  = 8
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
           dvr_mimo_prep_link_if.dst                   in_link,
    output logic                                       wr_valid,
    output logic                     [ ROW_ADDR_W-1:0] wr_addr,
    output logic                     [   STREAM_W-1:0] wr_stream,
    output chan_t                    [ NUM_CHAINS-1:0] wr_filter,
    output chan_t                    [NUM_STREAMS-1:0] wr_cancel,
    output logic                     [     SINR_W-1:0] wr_sinr,
    output logic                     [    SHIFT_W-1:0] wr_shift,
    output logic                                       wr_done,
    output logic                                       wr_first,
    output logic                     [      TAG_W-1:0] wr_tag,
    output logic                                       wr_legacy
);

  typedef in_link.word_t word_t;

  logic  in_valid;
  word_t in_word;

  assign in_valid = in_link.valid;
  assign in_word  = in_link.word;

  localparam int UNBIAS_W = 17;
  localparam int UNBIAS_FRAC = 16;
  localparam logic [UNBIAS_W-1:0] UNBIAS_ONE = UNBIAS_W'(1) << UNBIAS_FRAC;
  localparam logic [UNBIAS_W-1:0] UNBIAS_MIN = UNBIAS_ONE >> 6;
  localparam int DEN_W = NORM_W + 1;
  localparam int SINR_Q12_MAX = ((1 << SINR_W) - 1) << (12 - SINR_FRAC);

  typedef struct packed {
    word_t                    word;
    logic [MANT_W-1:0]        norm_mant;
    logic signed [EXPO_W-1:0] norm_exp;
  } payload_t;

  function automatic logic signed [EXPO_W-1:0] msb_of(input logic [NORM_W-1:0] value);
    logic signed [EXPO_W-1:0] position;
    position = '0;
    for (int b = 0; b < NORM_W; b++) if (value[b]) position = EXPO_W'(b);
    return position;
  endfunction

  // R0, rows only
  logic  r0_valid;
  word_t r0;

  always_ff @(posedge clk) begin
    if (!rst_n) r0_valid <= 1'b0;
    else r0_valid <= in_valid && in_word.is_row;
  end

  always_ff @(posedge clk) begin
    if (in_valid) r0 <= in_word;
  end

  // R1, inverse norm squared, denominator, normalized norm
  logic r1_valid;
  word_t r1;
  logic [MANT_W-1:0] r1_inv_square;
  logic [DEN_W-1:0] r1_den;
  logic [MANT_W-1:0] r1_norm_mant;
  logic signed [EXPO_W-1:0] r1_norm_exp;

  always_ff @(posedge clk) begin
    if (!rst_n) r1_valid <= 1'b0;
    else r1_valid <= r0_valid;
  end

  always_ff @(posedge clk) begin
    logic signed [EXPO_W-1:0] position;
    position = msb_of(r0.norm);
    r1 <= r0;
    r1_inv_square <= MANT_W'((2 * MANT_W)'(r0.body.row.inv_mant) *
                             (2 * MANT_W)'(r0.body.row.inv_mant) >> MANT_W);
    r1_den <= DEN_W'(noise_norm(r0.side.noise_var)) + DEN_W'(r0.body.row.resid);
    if (position >= EXPO_W'(MANT_W - 1))
      r1_norm_mant <= MANT_W'(r0.norm >> (position - EXPO_W'(MANT_W - 1)));
    else r1_norm_mant <= MANT_W'(r0.norm << (EXPO_W'(MANT_W - 1) - position));
    r1_norm_exp <= position;
  end

  // R2, noise times inverse norm squared
  logic r2_valid;
  word_t r2;
  logic [DEN_W-1:0] r2_den;
  logic [NOISE_MANT_W+MANT_W-1:0] r2_mse_raw;
  logic [MANT_W-1:0] r2_norm_mant;
  logic signed [EXPO_W-1:0] r2_norm_exp;

  always_ff @(posedge clk) begin
    if (!rst_n) r2_valid <= 1'b0;
    else r2_valid <= r1_valid;
  end

  always_ff @(posedge clk) begin
    r2 <= r1;
    r2_den <= r1_den;
    r2_mse_raw <= r1.side.noise_var.mantissa * r1_inv_square;
    r2_norm_mant <= r1_norm_mant;
    r2_norm_exp <= r1_norm_exp;
  end

  // R3, MSE and unbiasing factor, both reciprocals started
  logic [UNBIAS_W-1:0] unbias;
  payload_t payload_in;

  always_comb begin
    logic signed [63:0] mse;
    mse = noise_shift(64'(r2_mse_raw), r2.side.noise_var, -(2 * int'(r2.body.row.inv_exp) + 2));
    if (r2.body.row.inv_mant == '0 || mse > 64'(UNBIAS_ONE)) mse = 64'(UNBIAS_ONE);
    if (r2.side.beamformed) unbias = UNBIAS_ONE;
    else if (64'(UNBIAS_ONE) - mse < 64'(UNBIAS_MIN)) unbias = UNBIAS_MIN;
    else unbias = UNBIAS_W'(64'(UNBIAS_ONE) - mse);
    payload_in.word = r2;
    payload_in.norm_mant = r2_norm_mant;
    payload_in.norm_exp = r2_norm_exp;
  end

  logic g_valid;
  logic [MANT_W-1:0] g_mant;
  logic signed [EXPO_W-1:0] g_exp;
  payload_t g_payload;
  logic [MANT_W-1:0] d_mant;
  logic signed [EXPO_W-1:0] d_exp;
  logic d_zero;
  /* verilator lint_off UNUSEDSIGNAL */  // the second reciprocal runs in step with the first
  logic g_zero;
  logic d_mant_valid;
  logic [0:0] d_user;
  /* verilator lint_on UNUSEDSIGNAL */

  dvr_recip #(
      .IN_W(UNBIAS_W),
      .IN_FRAC(UNBIAS_FRAC),
      .MANT_W(MANT_W),
      .EXPONENT_W(EXPO_W),
      .USER_W($bits(payload_t))
  ) u_recip_unbias (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(r2_valid),
      .in_data(unbias),
      .in_user(payload_in),
      .out_valid(g_valid),
      .out_mant(g_mant),
      .out_exp(g_exp),
      .out_zero(g_zero),
      .out_user(g_payload)
  );

  dvr_recip #(
      .IN_W(DEN_W),
      .IN_FRAC(NORM_FRAC),
      .MANT_W(MANT_W),
      .EXPONENT_W(EXPO_W),
      .USER_W(1)
  ) u_recip_den (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(r2_valid),
      .in_data(r2_den),
      .in_user(1'b0),
      .out_valid(d_mant_valid),
      .out_mant(d_mant),
      .out_exp(d_exp),
      .out_zero(d_zero),
      .out_user(d_user)
  );

  // R4, gain and SNR products
  logic r4_valid;
  word_t r4;
  logic [2*MANT_W-1:0] r4_gain;
  logic signed [EXPO_W-1:0] r4_gain_exp;
  logic [2*MANT_W-1:0] r4_snr;
  logic signed [EXPO_W+1:0] r4_snr_exp;
  logic r4_den_zero;

  always_ff @(posedge clk) begin
    if (!rst_n) r4_valid <= 1'b0;
    else r4_valid <= g_valid;
  end

  always_ff @(posedge clk) begin
    r4 <= g_payload.word;
    r4_gain <= g_payload.word.body.row.inv_mant * g_mant;
    r4_gain_exp <= g_payload.word.body.row.inv_exp + g_exp;
    r4_snr <= g_payload.norm_mant * d_mant;
    r4_snr_exp <= (EXPO_W + 2)'(g_payload.norm_exp) + (EXPO_W + 2)'(d_exp);
    r4_den_zero <= d_zero;
  end

  // R5, gain normalized to [1, 2), SINR in Q.12
  logic r5_valid;
  word_t r5;
  logic [MANT_W-1:0] r5_gain_mant;
  logic signed [EXPO_W-1:0] r5_gain_exp;
  logic [SINR_W-1:0] r5_sinr;

  always_ff @(posedge clk) begin
    if (!rst_n) r5_valid <= 1'b0;
    else r5_valid <= r4_valid;
  end

  always_ff @(posedge clk) begin
    logic signed [63:0] snr;
    logic signed [63:0] sinr;
    r5 <= r4;
    if (r4_gain[2*MANT_W-1]) begin
      r5_gain_mant <= r4_gain[2*MANT_W-1:MANT_W];
      r5_gain_exp  <= r4_gain_exp + 1'b1;
    end else begin
      r5_gain_mant <= r4_gain[2*MANT_W-2:MANT_W-1];
      r5_gain_exp  <= r4_gain_exp;
    end
    if (r4_snr_exp > 26) snr = 64'(SINR_Q12_MAX) + 64'd8192;
    else snr = shift_round(64'(r4_snr), 30 - int'(r4_snr_exp));
    sinr = snr - (r4.side.beamformed ? 64'd0 : 64'd4096);
    if (r4_den_zero || sinr > 64'(SINR_Q12_MAX)) sinr = 64'(SINR_Q12_MAX);
    if (sinr < 0) sinr = '0;
    r5_sinr <= SINR_W'(saturate(shift_round(sinr, 12 - SINR_FRAC), SINR_W + 1));
  end

  // R6, filter and cancellation products
  localparam int F_PROD_W = CH_W + MANT_W + 1;
  localparam int C_PROD_W = ENTRY_W + MANT_W + 1;

  logic r6_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // only the row fields are left at this point
  word_t r6;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [F_PROD_W-1:0] f_re[NUM_CHAINS];
  logic signed [F_PROD_W-1:0] f_im[NUM_CHAINS];
  logic signed [C_PROD_W-1:0] c_re[NUM_STREAMS];
  logic signed [C_PROD_W-1:0] c_im[NUM_STREAMS];
  logic [SHIFT_W-1:0] r6_shift;
  int r6_filter_drop;
  int r6_cancel_drop;
  logic [SINR_W-1:0] r6_sinr;

  always_ff @(posedge clk) begin
    if (!rst_n) r6_valid <= 1'b0;
    else r6_valid <= r5_valid;
  end

  // The detector shifts F y right by the row shift, 2 - gain exponent, which
  // is clamped so that the filter absorbs whatever the shift cannot.
  always_ff @(posedge clk) begin
    int wanted;
    int shift;
    wanted = 2 - int'(r5_gain_exp);
    shift  = wanted < 0 ? 0 : (wanted > (1 << SHIFT_W) - 1 ? (1 << SHIFT_W) - 1 : wanted);
    r6 <= r5;
    r6_shift <= SHIFT_W'(shift);
    r6_filter_drop <= MANT_W - (shift - wanted);
    r6_cancel_drop <= 15 + ENTRY_FRAC - CANCEL_FRAC - int'(r5_gain_exp);
    r6_sinr <= r5_sinr;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      f_re[c] <= r5.body.row.q_top[c].re * $signed({1'b0, r5_gain_mant});
      f_im[c] <= -(r5.body.row.q_top[c].im * $signed({1'b0, r5_gain_mant}));
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (r5.body.row.cancel_valid[s]) begin
        c_re[s] <= r5.body.row.cancel[s].re * $signed({1'b0, r5_gain_mant});
        c_im[s] <= r5.body.row.cancel[s].im * $signed({1'b0, r5_gain_mant});
      end else begin
        c_re[s] <= '0;
        c_im[s] <= '0;
      end
    end
  end

  // R7, row written. The tag moves on one cycle after the write, together
  // with the store's row count, so that the detector never pairs a new tag
  // with the old count.
  logic [TAG_W-1:0] row_tag;
  logic row_legacy;

  always_ff @(posedge clk) begin
    if (!rst_n) wr_valid <= 1'b0;
    else wr_valid <= r6_valid;
  end

  always_ff @(posedge clk) begin
    logic [STREAM_W-1:0] step;
    if (!rst_n) begin
      wr_tag <= '0;
      wr_legacy <= 1'b0;
    end else if (wr_valid) begin
      wr_tag <= row_tag;
      wr_legacy <= row_legacy;
    end
    row_tag <= r6.side.tag;
    row_legacy <= r6.side.legacy;
    step = r6.side.beamformed ? r6.qr_index : r6.side.nss_m1 - r6.qr_index;
    wr_addr <= ROW_ADDR_W'(r6.side.subcarrier) * (ROW_ADDR_W'(r6.side.nss_m1) + 1'b1) +
        ROW_ADDR_W'(step);
    wr_stream <= r6.stream;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      wr_filter[c].re <= CH_W'(saturate(shift_round(64'(f_re[c]), r6_filter_drop), CH_W));
      wr_filter[c].im <= CH_W'(saturate(shift_round(64'(f_im[c]), r6_filter_drop), CH_W));
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      wr_cancel[s].re <= CH_W'(saturate(shift_round(64'(c_re[s]), r6_cancel_drop), CH_W));
      wr_cancel[s].im <= CH_W'(saturate(shift_round(64'(c_im[s]), r6_cancel_drop), CH_W));
    end
    wr_sinr  <= r6_sinr;
    wr_shift <= r6_shift;
    wr_done  <= r6.side.last && r6.qr_index == r6.side.nss_m1;
    wr_first <= r6.side.subcarrier == '0 && r6.qr_index == '0;
  end

endmodule
