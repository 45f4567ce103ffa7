// Pipelined reciprocal of an unsigned fixed-point number, one result per
// cycle. The input is normalized to f in [1, 2) by its leading one, a ROM
// gives an 11-bit seed of 1/f, and one Newton-Raphson step y = y0 (2 - f y0)
// refines it. The result is a mantissa in [1, 2) and a signed exponent.
module dvr_recip #(
    parameter int IN_W       = 16,
    parameter int IN_FRAC    = 0,
    parameter int MANT_W     = 16,
    parameter int EXPONENT_W = 8,
    parameter int USER_W     = 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic        [      IN_W-1:0] in_data,
    input  logic        [    USER_W-1:0] in_user,
    output logic                         out_valid,
    output logic        [    MANT_W-1:0] out_mant,
    output logic signed [EXPONENT_W-1:0] out_exp,
    output logic                         out_zero,
    output logic        [    USER_W-1:0] out_user
);

  localparam int LATENCY = 7;
  localparam int LEAD_W = (IN_W > 1) ? $clog2(IN_W) : 1;
  localparam int F_W = 18;
  localparam int INDEX_W = 8;
  localparam int SEED_W = 11;
  localparam int T_FRAC = 20;
  localparam int PROD_W = F_W + SEED_W;
  localparam int Y_W = SEED_W + T_FRAC + 1;
  localparam int DROP = Y_W - 1 - MANT_W;
  localparam logic [MANT_W:0] ONE = (MANT_W + 1)'(1) << (MANT_W - 1);

  logic [LATENCY-1:0] valid_pipe;
  logic [USER_W-1:0] user_pipe[LATENCY];
  logic [5:1] zero_pipe;
  logic signed [EXPONENT_W-1:0] exp_pipe[1:5];

  // Input
  logic [IN_W-1:0] x_in;

  // Leading one
  logic [IN_W-1:0] x_lead;
  logic [LEAD_W-1:0] lead;
  logic [LEAD_W-1:0] lead_comb;

  // Normalized mantissa, Q1.17
  logic [F_W-1:0] f_norm;
  logic [F_W-1:0] f_seed;
  logic [SEED_W-1:0] seed;
  logic [SEED_W-1:0] y0_seed;

  // Newton-Raphson step
  logic [PROD_W-1:0] f_y0;
  logic [T_FRAC:0] t_two;
  logic [SEED_W-1:0] y0_step;
  logic [Y_W-1:0] y1;

  // Rounding
  logic [MANT_W:0] mant_round;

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

  // Stage 1, input
  always_ff @(posedge clk) begin
    x_in <= in_data;
  end

  // Stage 2, leading one
  always_comb begin
    lead_comb = '0;
    for (int i = 0; i < IN_W; i++) begin
      if (x_in[i]) begin
        lead_comb = LEAD_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    x_lead <= x_in;
    lead <= lead_comb;
    zero_pipe[1] <= (x_in == '0);
    // 1/X = (1/f) 2^(IN_FRAC - lead), reported as (2/f) 2^(IN_FRAC - lead - 1)
    exp_pipe[1] <= EXPONENT_W'(IN_FRAC - 1) - EXPONENT_W'(lead_comb);
  end

  // Stage 3, normalize
  if (IN_W >= F_W) begin : g_trim
    /* verilator lint_off UNUSEDSIGNAL */  // bits below the 18-bit mantissa are dropped
    logic [IN_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */

    assign shifted = x_lead << (LEAD_W'(IN_W - 1) - lead);
    assign f_norm  = shifted[IN_W-1-:F_W];
  end else begin : g_pad
    logic [IN_W-1:0] shifted;

    assign shifted = x_lead << (LEAD_W'(IN_W - 1) - lead);
    assign f_norm  = {shifted, {(F_W - IN_W) {1'b0}}};
  end

  always_ff @(posedge clk) begin
    f_seed <= f_norm;
    zero_pipe[2] <= zero_pipe[1];
    exp_pipe[2] <= exp_pipe[1];
  end

  // Stage 4, seed
  dvr_recip_rom u_rom (
      .addr(f_seed[F_W-2-:INDEX_W]),
      .seed(seed)
  );

  logic [F_W-1:0] f_step;

  always_ff @(posedge clk) begin
    f_step <= f_seed;
    y0_seed <= seed;
    zero_pipe[3] <= zero_pipe[2];
    exp_pipe[3] <= exp_pipe[2];
  end

  // Stage 5, t = 2 - f y0, kept to T_FRAC fraction bits
  assign f_y0 = f_step * y0_seed;

  always_ff @(posedge clk) begin
    t_two <= (T_FRAC + 1)'(({2'b10, {(PROD_W - 1) {1'b0}}} - {1'b0, f_y0}) >> (PROD_W - 1 - T_FRAC));
    y0_step <= y0_seed;
    zero_pipe[4] <= zero_pipe[3];
    exp_pipe[4] <= exp_pipe[3];
  end

  // Stage 6, y1 = y0 t
  always_ff @(posedge clk) begin
    y1 <= y0_step * t_two;
    zero_pipe[5] <= zero_pipe[4];
    exp_pipe[5] <= exp_pipe[4];
  end

  // Stage 7, round 2 y1 to MANT_W bits. A carry out means 2 y1 rounded up to 2.0,
  // which goes out as 1.0 with the exponent raised by one.
  assign mant_round = (MANT_W + 1)'((y1 + (Y_W'(1) << (DROP - 1))) >> DROP);

  always_ff @(posedge clk) begin
    out_zero <= zero_pipe[5];
    if (zero_pipe[5]) begin
      out_mant <= '1;
      out_exp  <= {1'b0, {(EXPONENT_W - 1) {1'b1}}};
    end else if (mant_round[MANT_W]) begin
      out_mant <= ONE[MANT_W-1:0];
      out_exp  <= exp_pipe[5] + 1'b1;
    end else begin
      out_mant <= mant_round[MANT_W-1:0];
      out_exp  <= exp_pipe[5];
    end
  end

  assign out_valid = valid_pipe[LATENCY-1];
  assign out_user  = user_pipe[LATENCY-1];

endmodule
