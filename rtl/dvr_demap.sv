// Soft demapper. Each soft symbol is scaled to constellation units (points at
// +-1, +-3, ...), the piecewise-linear bit metrics are formed on I and Q, and
// each metric is weighted by the SINR times a per-modulation gain, rounded and
// saturated to 5 bits. One subcarrier enters per cycle into a four-stage
// pipeline whose empty stages fill up while the output is held. A flush drops
// the subcarriers of its tag from every stage.
module dvr_demap
  import dvr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dvr_pkt_if.unit pkt,
    dvr_soft_if.dst soft_in,
    dvr_llr_if.src  llr_out
);

  // Fixed-point formats
  localparam int ROOT_FRAC = 12;
  localparam int GAIN_FRAC = 12;
  localparam int Y_FRAC = 8;
  localparam int WEIGHT_FRAC = 6;
  localparam int ROOT_W = 16;
  localparam int Y_W = 16;
  localparam int WEIGHT_W = 18;
  localparam int MOD_GAIN_W = 15;
  localparam int RAW_WEIGHT_W = SINR_W + MOD_GAIN_W - (SINR_FRAC + GAIN_FRAC - WEIGHT_FRAC);
  localparam int Y_SHIFT = SOFT_FRAC + ROOT_FRAC - Y_FRAC;
  localparam int WEIGHT_SHIFT = SINR_FRAC + GAIN_FRAC - WEIGHT_FRAC;
  localparam int PRODUCT_SHIFT = Y_FRAC + WEIGHT_FRAC;
  localparam int PRODUCT_W = Y_W + WEIGHT_W + 1;
  localparam int SCALED_W = PRODUCT_W - PRODUCT_SHIFT;
  localparam logic [WEIGHT_W-1:0] WEIGHT_MAX = '1;
  localparam logic signed [SCALED_W-1:0] SCALED_MAX = 15;
  localparam logic signed [SCALED_W-1:0] SCALED_MIN = -15;

  // Constellation roots sqrt(2), sqrt(10), sqrt(42) and gains 4 / norm
  localparam logic [ROOT_W-1:0] ROOT_BPSK = 16'd4096;
  localparam logic [ROOT_W-1:0] ROOT_QPSK = 16'd5793;
  localparam logic [ROOT_W-1:0] ROOT_QAM16 = 16'd12953;
  localparam logic [ROOT_W-1:0] ROOT_QAM64 = 16'd26545;
  localparam logic [MOD_GAIN_W-1:0] GAIN_BPSK = 15'd16384;
  localparam logic [MOD_GAIN_W-1:0] GAIN_QPSK = 15'd8192;
  localparam logic [MOD_GAIN_W-1:0] GAIN_QAM16 = 15'd1638;
  localparam logic [MOD_GAIN_W-1:0] GAIN_QAM64 = 15'd390;

  // Decision levels in constellation units
  localparam logic signed [Y_W-1:0] LEVEL_2 = Y_W'(2 << Y_FRAC);
  localparam logic signed [Y_W-1:0] LEVEL_4 = Y_W'(4 << Y_FRAC);

  typedef struct packed {
    modulation_e         modulation;
    logic [STREAM_W-1:0] stream;
    logic                last;
    logic [TAG_W-1:0]    tag;
  } side_t;

  // Stage valids and enables
  logic valid_y;
  logic valid_metric;
  logic valid_scaled;
  logic enable_y;
  logic enable_metric;
  logic enable_scaled;
  logic enable_out;

  assign enable_out = !llr_out.valid || llr_out.ready;
  assign enable_scaled = !valid_scaled || enable_out;
  assign enable_metric = !valid_metric || enable_scaled;
  assign enable_y = !valid_y || enable_metric;
  assign soft_in.ready = rst_n && enable_y;

  // Entries of a flushed tag, wherever they are
  logic flush_in;
  logic flush_y;
  logic flush_metric;
  logic flush_scaled;
  logic flush_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_y <= 1'b0;
      valid_metric <= 1'b0;
      valid_scaled <= 1'b0;
      llr_out.valid <= 1'b0;
    end else begin
      if (enable_y) valid_y <= soft_in.valid && !flush_in;
      else if (flush_y) valid_y <= 1'b0;
      if (enable_metric) valid_metric <= valid_y && !flush_y;
      else if (flush_metric) valid_metric <= 1'b0;
      if (enable_scaled) valid_scaled <= valid_metric && !flush_metric;
      else if (flush_scaled) valid_scaled <= 1'b0;

      // The output entry may still be taken in the cycle of its flush
      if (enable_out) llr_out.valid <= valid_scaled && !flush_scaled;
      else if (flush_out) llr_out.valid <= 1'b0;
    end
  end

  // Stage 1: constellation units and SINR weight
  logic [ROOT_W-1:0] root;
  logic [MOD_GAIN_W-1:0] gain;

  always_comb begin
    unique case (soft_in.modulation)
      MOD_QPSK: begin
        root = ROOT_QPSK;
        gain = GAIN_QPSK;
      end
      MOD_QAM16: begin
        root = ROOT_QAM16;
        gain = GAIN_QAM16;
      end
      MOD_QAM64: begin
        root = ROOT_QAM64;
        gain = GAIN_QAM64;
      end
      default: begin
        root = ROOT_BPSK;
        gain = GAIN_BPSK;
      end
    endcase
  end

  logic signed [SOFT_W+ROOT_W:0] product_re;
  logic signed [SOFT_W+ROOT_W:0] product_im;
  logic [SINR_W+MOD_GAIN_W-1:0] product_sinr;

  assign product_re   = soft_in.data.re * $signed({1'b0, root}) + (1 <<< (Y_SHIFT - 1));
  assign product_im   = soft_in.data.im * $signed({1'b0, root}) + (1 <<< (Y_SHIFT - 1));
  assign product_sinr = soft_in.sinr * gain + (1 << (WEIGHT_SHIFT - 1));

  logic signed [Y_W-1:0] y_re;
  logic signed [Y_W-1:0] y_im;
  logic [RAW_WEIGHT_W-1:0] raw_weight;
  side_t side_y;
  side_t side_metric;
  side_t side_scaled;

  assign flush_in = pkt.flush_valid && soft_in.tag == pkt.flush_tag;
  assign flush_y = pkt.flush_valid && side_y.tag == pkt.flush_tag;
  assign flush_metric = pkt.flush_valid && side_metric.tag == pkt.flush_tag;
  assign flush_scaled = pkt.flush_valid && side_scaled.tag == pkt.flush_tag;
  assign flush_out = pkt.flush_valid && llr_out.tag == pkt.flush_tag;

  always_ff @(posedge clk) begin
    if (enable_y) begin
      y_re <= Y_W'(product_re >>> Y_SHIFT);
      y_im <= Y_W'(product_im >>> Y_SHIFT);
      raw_weight <= RAW_WEIGHT_W'(product_sinr >> WEIGHT_SHIFT);
      side_y <= '{soft_in.modulation, soft_in.stream, soft_in.last, soft_in.tag};
    end
  end

  // Stage 2: bit metrics and weight clamp
  function automatic logic signed [Y_W-1:0] abs_value(input logic signed [Y_W-1:0] value);
    return value < 0 ? -value : value;
  endfunction

  logic signed [Y_W-1:0] abs_re;
  logic signed [Y_W-1:0] abs_im;
  logic signed [Y_W-1:0] metric_next[MAX_BPSC];

  assign abs_re = abs_value(y_re);
  assign abs_im = abs_value(y_im);

  always_comb begin
    for (int k = 0; k < MAX_BPSC; k++) metric_next[k] = '0;
    unique case (side_y.modulation)
      MOD_QPSK: begin
        metric_next[0] = y_re;
        metric_next[1] = y_im;
      end
      MOD_QAM16: begin
        metric_next[0] = y_re;
        metric_next[1] = LEVEL_2 - abs_re;
        metric_next[2] = y_im;
        metric_next[3] = LEVEL_2 - abs_im;
      end
      MOD_QAM64: begin
        metric_next[0] = y_re;
        metric_next[1] = LEVEL_4 - abs_re;
        metric_next[2] = LEVEL_2 - abs_value(abs_re - LEVEL_4);
        metric_next[3] = y_im;
        metric_next[4] = LEVEL_4 - abs_im;
        metric_next[5] = LEVEL_2 - abs_value(abs_im - LEVEL_4);
      end
      default: metric_next[0] = y_re;
    endcase
  end

  logic signed [Y_W-1:0] metric[MAX_BPSC];
  logic [WEIGHT_W-1:0] weight;

  always_ff @(posedge clk) begin
    if (enable_metric) begin
      metric <= metric_next;
      weight <= raw_weight > RAW_WEIGHT_W'(WEIGHT_MAX) ? WEIGHT_MAX : WEIGHT_W'(raw_weight);
      side_metric <= side_y;
    end
  end

  // Stage 3: weighting and rounding
  logic signed [PRODUCT_W-1:0] product[MAX_BPSC];
  logic signed [ SCALED_W-1:0] scaled [MAX_BPSC];

  always_comb begin
    for (int k = 0; k < MAX_BPSC; k++) begin
      product[k] = metric[k] * $signed({1'b0, weight}) + (1 <<< (PRODUCT_SHIFT - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (enable_scaled) begin
      for (int k = 0; k < MAX_BPSC; k++) scaled[k] <= SCALED_W'(product[k] >>> PRODUCT_SHIFT);
      side_scaled <= side_metric;
    end
  end

  // Stage 4: saturation
  always_ff @(posedge clk) begin
    if (enable_out) begin
      for (int k = 0; k < MAX_BPSC; k++) begin
        if (scaled[k] > SCALED_MAX) llr_out.data[k] <= LLR_W'(SCALED_MAX);
        else if (scaled[k] < SCALED_MIN) llr_out.data[k] <= LLR_W'(SCALED_MIN);
        else llr_out.data[k] <= LLR_W'(scaled[k]);
      end
      llr_out.modulation <= side_scaled.modulation;
      llr_out.stream <= side_scaled.stream;
      llr_out.last <= side_scaled.last;
      llr_out.tag <= side_scaled.tag;
    end
  end

endmodule
