// Training power sums of the channel estimator. Over the used bins of T1 and
// T2 we accumulate |T2 - T1|^2, |T2 + T1|^2 and Im(T2 conj(T1)), summed over
// the enabled chains, then hand them to the noise block for phase alignment
// and scaling, and take the base-2 logarithms of signal and noise for the SNR.
module dvr_chest_power
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS = MAX_CHAINS,
    parameter int SUM_W = 42,
    parameter int LOG_W = $clog2(SUM_W) + 6,
    parameter int NOISE_STEP_W = 5
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           cancel,
    input  logic                           clear,
    input  logic                           first_valid,
    input  logic                           second_valid,
    input  bin_t        [  NUM_CHAINS-1:0] in_data,
    input  logic                           align_start,
    input  logic                           align_load,
    input  logic                           noise_start,
    input  logic signed [NOISE_STEP_W-1:0] noise_step,
    input  logic        [             2:0] enabled_chains,
    output logic                           sums_pending,
    output logic                           align_valid,
    output logic                           noise_valid,
    output noise_t                         noise_value,
    output logic        [       LOG_W-1:0] signal_log,
    output logic        [       LOG_W-1:0] noise_log,
    output logic signed [             BIN_W:0] lane_a        [NUM_CHAINS][3],
    output logic signed [             BIN_W:0] lane_b        [NUM_CHAINS][3],
    input  logic signed [       2*BIN_W+1:0] lane_product  [NUM_CHAINS][3]
);

  localparam int FACTOR_W = BIN_W + 1;
  localparam int PRODUCT_W = 2 * FACTOR_W;
  localparam int LANES = 3;
  localparam int CHAIN_SUM_W = PRODUCT_W + $clog2(2 * NUM_CHAINS);

  localparam int SHARED_W = 32;

  typedef logic signed [FACTOR_W-1:0] factor_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  logic [SHARED_W/2-1:0] shared_a;
  logic [SHARED_W/2-1:0] shared_b;
  logic [SHARED_W-1:0] shared_product;

  // Operands of the two product cycles that follow each T2
  bin_t [NUM_CHAINS-1:0] first_bin;
  bin_t [NUM_CHAINS-1:0] t1_bin;
  bin_t [NUM_CHAINS-1:0] t2_bin;
  factor_t [NUM_CHAINS-1:0] diff_re;
  factor_t [NUM_CHAINS-1:0] diff_im;
  factor_t [NUM_CHAINS-1:0] add_re;
  factor_t [NUM_CHAINS-1:0] add_im;
  logic first_phase;
  logic second_phase;

  always_ff @(posedge clk) begin
    if (first_valid) first_bin <= in_data;
  end

  always_ff @(posedge clk) begin
    if (second_valid) begin
      t1_bin <= first_bin;
      t2_bin <= in_data;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        diff_re[c] <= FACTOR_W'(in_data[c].re) - FACTOR_W'(first_bin[c].re);
        diff_im[c] <= FACTOR_W'(in_data[c].im) - FACTOR_W'(first_bin[c].im);
        add_re[c]  <= FACTOR_W'(in_data[c].re) + FACTOR_W'(first_bin[c].re);
        add_im[c]  <= FACTOR_W'(in_data[c].im) + FACTOR_W'(first_bin[c].im);
      end
    end
  end

  // Three lanes per chain. First cycle |T2 - T1|^2 and Im T2 x Re T1, second
  // cycle |T2 + T1|^2 and Re T2 x Im T1. Outside the sum pass the first lane
  // of chain 0 does the noise block's products. The bank registers the
  // products, so they come back on the next cycle.
  product_t [NUM_CHAINS-1:0][LANES-1:0] product;

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (second_phase) begin
        lane_a[c][0] = add_re[c];
        lane_b[c][0] = add_re[c];
        lane_a[c][1] = add_im[c];
        lane_b[c][1] = add_im[c];
        lane_a[c][2] = FACTOR_W'(t2_bin[c].re);
        lane_b[c][2] = FACTOR_W'(t1_bin[c].im);
      end else begin
        lane_a[c][0] = diff_re[c];
        lane_b[c][0] = diff_re[c];
        lane_a[c][1] = diff_im[c];
        lane_b[c][1] = diff_im[c];
        lane_a[c][2] = FACTOR_W'(t2_bin[c].im);
        lane_b[c][2] = FACTOR_W'(t1_bin[c].re);
      end
    end
    if (!first_phase && !second_phase) begin
      lane_a[0][0] = FACTOR_W'({1'b0, shared_a});
      lane_b[0][0] = FACTOR_W'({1'b0, shared_b});
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      for (int lane = 0; lane < LANES; lane++) product[c][lane] = lane_product[c][lane];
    end
  end

  assign shared_product = SHARED_W'(product[0][0]);

  // Sums over chains, then over bins
  logic [1:0] product_valid;
  logic [1:0] chain_valid;
  logic signed [CHAIN_SUM_W-1:0] square_chain_sum;
  logic signed [CHAIN_SUM_W-1:0] cross_chain_sum;
  logic [SUM_W-1:0] noise_sum;
  logic [SUM_W-1:0] signal_sum;
  logic signed [SUM_W-1:0] cross_sum;
  logic [SUM_W-1:0] aligned_diff;
  logic [SUM_W-1:0] aligned_add;

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      first_phase <= 1'b0;
      second_phase <= 1'b0;
      product_valid <= '0;
      chain_valid <= '0;
    end else begin
      first_phase <= second_valid;
      second_phase <= first_phase;
      product_valid <= {second_phase, first_phase};
      chain_valid <= product_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [CHAIN_SUM_W-1:0] square_total;
    logic signed [CHAIN_SUM_W-1:0] cross_total;
    square_total = '0;
    cross_total  = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      square_total = square_total + CHAIN_SUM_W'(product[c][0]) + CHAIN_SUM_W'(product[c][1]);
      cross_total  = cross_total + CHAIN_SUM_W'(product[c][2]);
    end
    square_chain_sum <= square_total;
    cross_chain_sum  <= cross_total;
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      noise_sum  <= '0;
      signal_sum <= '0;
      cross_sum  <= '0;
    end else if (chain_valid[0]) begin
      noise_sum <= noise_sum + SUM_W'(square_chain_sum);
      cross_sum <= cross_sum + SUM_W'(cross_chain_sum);
    end else if (chain_valid[1]) begin
      signal_sum <= signal_sum + SUM_W'(square_chain_sum);
      cross_sum  <= cross_sum - SUM_W'(cross_chain_sum);
    end else if (align_load && align_valid) begin
      noise_sum  <= aligned_diff;
      signal_sum <= aligned_add;
    end
  end

  assign sums_pending = first_phase || second_phase || product_valid != '0 || chain_valid != '0;

  // Noise variance and logarithms
  dvr_chest_noise #(
      .SUM_W(SUM_W)
  ) u_noise (
      .clk(clk),
      .rst_n(rst_n),
      .align_start(align_start),
      .in_diff(noise_sum),
      .in_add(signal_sum),
      .in_cross(cross_sum),
      .align_valid(align_valid),
      .mult_a(shared_a),
      .mult_b(shared_b),
      .mult_product(shared_product),
      .out_diff(aligned_diff),
      .out_add(aligned_add),
      .in_valid(noise_start),
      .in_sum(noise_sum),
      .in_chains(enabled_chains),
      .in_step(noise_step),
      .out_valid(noise_valid),
      .out_noise(noise_value)
  );

  // One logarithm for both sums, the signal sum a cycle ahead of the noise
  logic log_second;
  logic log_capture;
  logic [LOG_W-1:0] log_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_second  <= 1'b0;
      log_capture <= 1'b0;
    end else begin
      log_second  <= noise_start;
      log_capture <= log_second;
    end
  end

  dvr_agc_det_log2 #(
      .IN_W (SUM_W),
      .OUT_W(LOG_W)
  ) u_log (
      .clk(clk),
      .in_valid(noise_start || log_second),
      .in_data(log_second ? noise_sum : signal_sum),
      .out_log(log_value)
  );

  always_ff @(posedge clk) begin
    if (log_capture) signal_log <= log_value;
  end

  assign noise_log = log_value;

endmodule
