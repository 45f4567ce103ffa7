// Half-band decimator by 2 for one chain, 39 taps. Odd-numbered inputs go to
// a 20-deep line that feeds the ten symmetric coefficient pairs, and even ones
// to a 10-deep line whose oldest sample is the centre tap (one half). Each odd
// input starts an output, computed with two multipliers per rail over five
// slots, so the odd line stays still while it is read.
module dvr_fe_halfband
  import dvr_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    clear,
    input  logic    in_valid,
    input  sample_t in_sample,
    output logic    out_valid,
    output sample_t out_sample
);

  localparam int TAPS = 39;
  localparam int PAIRS = (TAPS + 1) / 4;
  localparam int SLOTS = PAIRS / 2;
  localparam int ODD_LEN = 2 * PAIRS;
  localparam int EVEN_LEN = PAIRS;
  localparam int COEF_W = 16;
  localparam int COEF_FRAC = 16;
  localparam int SUM_W = SAMPLE_W + 1;
  localparam int PROD_W = SUM_W + COEF_W;
  localparam int ACC_W = 32;
  localparam int ROUNDED_W = ACC_W - COEF_FRAC;
  localparam logic signed [ACC_W-1:0] HALF = ACC_W'(1) <<< (COEF_FRAC - 1);
  localparam logic signed [ROUNDED_W-1:0] SAMPLE_MAX = ROUNDED_W'((1 <<< (SAMPLE_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] SAMPLE_MIN = -ROUNDED_W'(1 <<< (SAMPLE_W - 1));
  localparam int RAILS = 2;

  function automatic logic signed [SAMPLE_W-1:0] clip(input logic signed [ROUNDED_W-1:0] value);
    if (value > SAMPLE_MAX) return SAMPLE_MAX[SAMPLE_W-1:0];
    if (value < SAMPLE_MIN) return SAMPLE_MIN[SAMPLE_W-1:0];
    return value[SAMPLE_W-1:0];
  endfunction

  logic odd_next;
  logic trigger;
  logic run;
  logic [2:0] slot;
  logic signed [COEF_W-1:0] coef_a;
  logic signed [COEF_W-1:0] coef_b;

  logic signed [SAMPLE_W-1:0] odd_line[RAILS][ODD_LEN];
  logic signed [SAMPLE_W-1:0] even_line[RAILS][EVEN_LEN];
  logic signed [SAMPLE_W-1:0] centre[RAILS];
  logic signed [SAMPLE_W-1:0] input_rail[RAILS];

  // Slot pipeline flags
  logic mac_1;
  logic first_1;
  logic last_1;
  logic mac_2;
  logic first_2;
  logic last_2;
  logic done_3;

  logic signed [COEF_W-1:0] coef_a_1;
  logic signed [COEF_W-1:0] coef_b_1;
  logic signed [SUM_W-1:0] pair_a_1[RAILS];
  logic signed [SUM_W-1:0] pair_b_1[RAILS];
  logic signed [PROD_W-1:0] product_a_2[RAILS];
  logic signed [PROD_W-1:0] product_b_2[RAILS];
  logic signed [ACC_W-1:0] acc_3[RAILS];
  logic signed [ROUNDED_W-1:0] rounded[RAILS];

  assign input_rail[0] = in_sample.re;
  assign input_rail[1] = in_sample.im;
  assign trigger = in_valid && odd_next;

  // Input parity and slot counter
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      odd_next <= 1'b0;
      run <= 1'b0;
      slot <= '0;
    end else begin
      if (in_valid) odd_next <= !odd_next;
      if (trigger) begin
        run  <= 1'b1;
        slot <= '0;
      end else if (run) begin
        run  <= slot != 3'(SLOTS - 1);
        slot <= slot + 3'd1;
      end
    end
  end

  dvr_fe_halfband_coef u_coef (
      .slot  (slot),
      .coef_a(coef_a),
      .coef_b(coef_b)
  );

  // Sample lines, cleared so that a restart begins from silence
  for (genvar r = 0; r < RAILS; r++) begin : g_line
    always_ff @(posedge clk) begin
      if (clear) begin
        for (int k = 0; k < ODD_LEN; k++) odd_line[r][k] <= '0;
        for (int k = 0; k < EVEN_LEN; k++) even_line[r][k] <= '0;
      end else if (in_valid && odd_next) begin
        odd_line[r][0] <= input_rail[r];
        for (int k = 1; k < ODD_LEN; k++) odd_line[r][k] <= odd_line[r][k-1];
      end else if (in_valid) begin
        even_line[r][0] <= input_rail[r];
        for (int k = 1; k < EVEN_LEN; k++) even_line[r][k] <= even_line[r][k-1];
      end
    end

    always_ff @(posedge clk) begin
      if (trigger) centre[r] <= even_line[r][EVEN_LEN-1];
    end
  end

  // Stage valids
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      mac_1 <= 1'b0;
      first_1 <= 1'b0;
      last_1 <= 1'b0;
      mac_2 <= 1'b0;
      first_2 <= 1'b0;
      last_2 <= 1'b0;
      done_3 <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      mac_1 <= run;
      first_1 <= run && slot == '0;
      last_1 <= run && slot == 3'(SLOTS - 1);
      mac_2 <= mac_1;
      first_2 <= first_1;
      last_2 <= last_1;
      done_3 <= mac_2 && last_2;
      out_valid <= done_3;
    end
  end

  // Pair sums, products and accumulation per rail
  for (genvar r = 0; r < RAILS; r++) begin : g_rail
    always_ff @(posedge clk) begin
      if (run) begin
        pair_a_1[r] <= SUM_W'(odd_line[r][PAIRS-1-int'(slot)])
            + SUM_W'(odd_line[r][PAIRS+int'(slot)]);
        pair_b_1[r] <= SUM_W'(odd_line[r][PAIRS-1-SLOTS-int'(slot)])
            + SUM_W'(odd_line[r][PAIRS+SLOTS+int'(slot)]);
      end

      if (mac_1) begin
        product_a_2[r] <= pair_a_1[r] * coef_a_1;
        product_b_2[r] <= pair_b_1[r] * coef_b_1;
      end

      if (mac_2) begin
        acc_3[r] <= (first_2 ? ACC_W'(centre[r]) <<< (COEF_FRAC - 1) : acc_3[r])
            + ACC_W'(product_a_2[r]) + ACC_W'(product_b_2[r]);
      end
    end

    assign rounded[r] = ROUNDED_W'((acc_3[r] + HALF) >>> COEF_FRAC);
  end

  always_ff @(posedge clk) begin
    if (run) begin
      coef_a_1 <= coef_a;
      coef_b_1 <= coef_b;
    end
  end

  always_ff @(posedge clk) begin
    if (done_3) begin
      out_sample.re <= clip(rounded[0]);
      out_sample.im <= clip(rounded[1]);
    end
  end

endmodule
