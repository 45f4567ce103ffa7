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
    output logic        [     NOISE_W-1:0] noise_value,
    output logic        [       LOG_W-1:0] signal_log,
    output logic        [       LOG_W-1:0] noise_log
);

  localparam int SQ_W = 2 * (BIN_W + 1) + 1;

  bin_t [NUM_CHAINS-1:0] first_bin;
  logic signed [BIN_W:0] diff_re[NUM_CHAINS];
  logic signed [BIN_W:0] diff_im[NUM_CHAINS];
  logic signed [BIN_W:0] add_re[NUM_CHAINS];
  logic signed [BIN_W:0] add_im[NUM_CHAINS];
  logic [SQ_W-1:0] diff_sq[NUM_CHAINS];
  logic [SQ_W-1:0] add_sq[NUM_CHAINS];
  logic signed [SQ_W-1:0] cross_first[NUM_CHAINS];
  logic signed [SQ_W-1:0] cross_second[NUM_CHAINS];
  logic signed [SQ_W-1:0] cross_term[NUM_CHAINS];
  logic [SUM_W-1:0] diff_chain_sum;
  logic [SUM_W-1:0] add_chain_sum;
  logic signed [SUM_W-1:0] cross_chain_sum;
  logic [SUM_W-1:0] noise_sum;
  logic [SUM_W-1:0] signal_sum;
  logic signed [SUM_W-1:0] cross_sum;
  logic [SUM_W-1:0] aligned_diff;
  logic [SUM_W-1:0] aligned_add;
  logic [2:0] power_valid;

  always_ff @(posedge clk) begin
    if (first_valid) first_bin <= in_data;
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      diff_re[c] <= (BIN_W + 1)'(in_data[c].re) - (BIN_W + 1)'(first_bin[c].re);
      diff_im[c] <= (BIN_W + 1)'(in_data[c].im) - (BIN_W + 1)'(first_bin[c].im);
      add_re[c]  <= (BIN_W + 1)'(in_data[c].re) + (BIN_W + 1)'(first_bin[c].re);
      add_im[c]  <= (BIN_W + 1)'(in_data[c].im) + (BIN_W + 1)'(first_bin[c].im);
    end
  end

  // Im(T2 conj(T1)) in two products
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      cross_first[c]  <= SQ_W'(in_data[c].im * first_bin[c].re);
      cross_second[c] <= SQ_W'(in_data[c].re * first_bin[c].im);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      diff_sq[c] <= SQ_W'(diff_re[c] * diff_re[c]) + SQ_W'(diff_im[c] * diff_im[c]);
      add_sq[c]  <= SQ_W'(add_re[c] * add_re[c]) + SQ_W'(add_im[c] * add_im[c]);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CHAINS; c++) cross_term[c] <= cross_first[c] - cross_second[c];
  end

  // Sums over chains
  always_ff @(posedge clk) begin
    logic [SUM_W-1:0] diff_total;
    logic [SUM_W-1:0] add_total;
    diff_total = '0;
    add_total  = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      diff_total = diff_total + SUM_W'(diff_sq[c]);
      add_total  = add_total + SUM_W'(add_sq[c]);
    end
    diff_chain_sum <= diff_total;
    add_chain_sum  <= add_total;
  end

  always_ff @(posedge clk) begin
    logic signed [SUM_W-1:0] cross_total;
    cross_total = '0;
    for (int c = 0; c < NUM_CHAINS; c++) cross_total = cross_total + SUM_W'(cross_term[c]);
    cross_chain_sum <= cross_total;
  end

  // Sums over bins
  always_ff @(posedge clk) begin
    if (!rst_n || cancel) power_valid <= '0;
    else power_valid <= {power_valid[1:0], second_valid};
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      noise_sum  <= '0;
      signal_sum <= '0;
      cross_sum  <= '0;
    end else if (power_valid[2]) begin
      noise_sum  <= noise_sum + diff_chain_sum;
      signal_sum <= signal_sum + add_chain_sum;
      cross_sum  <= cross_sum + cross_chain_sum;
    end else if (align_load && align_valid) begin
      noise_sum  <= aligned_diff;
      signal_sum <= aligned_add;
    end
  end

  assign sums_pending = power_valid != '0;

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
      .out_diff(aligned_diff),
      .out_add(aligned_add),
      .in_valid(noise_start),
      .in_sum(noise_sum),
      .in_chains(enabled_chains),
      .in_step(noise_step),
      .out_valid(noise_valid),
      .out_noise(noise_value)
  );

  dvr_agc_det_log2 #(
      .IN_W (SUM_W),
      .OUT_W(LOG_W)
  ) u_signal_log (
      .clk(clk),
      .in_valid(noise_start),
      .in_data(signal_sum),
      .out_log(signal_log)
  );

  dvr_agc_det_log2 #(
      .IN_W (SUM_W),
      .OUT_W(LOG_W)
  ) u_noise_log (
      .clk(clk),
      .in_valid(noise_start),
      .in_data(noise_sum),
      .out_log(noise_log)
  );

endmodule
