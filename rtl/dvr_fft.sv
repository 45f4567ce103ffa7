// 64-point radix-2^3 single-path delay feedback FFT for one pipeline.
// Each burst of 64 samples runs through six butterflies with -j and W8
// rotations between them and one table twiddle multiply in the middle, and
// leaves as 64 bins in bit-reversed order. The bins are scaled by
// 2^-exponent, rounded and saturated to 16 bits. The whole pipeline holds
// while the bin output is stalled, and the input is not ready meanwhile.
module dvr_fft
  import dvr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dvr_burst_if.dst samples,
    dvr_bin_if.src   spectrum,

    output logic               overflow_event,
    output logic [BIN_IDX_W:0] overflow_count
);

  // Integer bits grow by one per butterfly from 14 after the first, and
  // FRAC fraction bits are kept from the first W8 rotation on.
  localparam int FRAC = 3;
  localparam int W1 = SAMPLE_W + 2;
  localparam int W2 = W1 + 1;
  localparam int W2R = W2 + FRAC;
  localparam int W3 = W2R + 1;
  localparam int W4 = W3 + 1;
  localparam int W5 = W4 + 1;
  localparam int W6 = W5 + 1;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);

  logic enable;
  logic in_fire;
  logic in_first;

  assign enable = !spectrum.valid || spectrum.ready;
  assign samples.ready = enable;
  assign in_fire = samples.valid && enable;

  always_ff @(posedge clk) begin
    if (!rst_n) in_first <= 1'b1;
    else if (in_fire) in_first <= samples.last;
  end

  // Tag and exponent queue, written at the first sample, read at the last bin
  burst_tag_t queue_tag[QUEUE_DEPTH];
  logic [EXP_W-1:0] queue_exponent[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_write;
  logic [QUEUE_PTR_W-1:0] queue_read;
  logic [QUEUE_PTR_W:0] queue_count;
  logic queue_push;
  logic queue_pop;

  assign queue_push = in_fire && in_first;

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_tag[queue_write] <= samples.tag;
      queue_exponent[queue_write] <= samples.exponent;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_write <= '0;
      queue_read  <= '0;
      queue_count <= '0;
    end else begin
      if (queue_push) queue_write <= queue_write + 1'b1;
      if (queue_pop) queue_read <= queue_read + 1'b1;
      queue_count <= queue_count + (QUEUE_PTR_W + 1)'(queue_push) - (QUEUE_PTR_W + 1)'(queue_pop);
    end
  end

  // First radix-8 half
  logic valid1;
  logic valid1j;
  logic valid2;
  logic valid2w;
  logic valid3;
  logic valid3t;
  logic signed [W1-1:0] re1;
  logic signed [W1-1:0] im1;
  logic signed [W1-1:0] re1j;
  logic signed [W1-1:0] im1j;
  logic signed [W2-1:0] re2;
  logic signed [W2-1:0] im2;
  logic signed [W2R-1:0] re2w;
  logic signed [W2R-1:0] im2w;
  logic signed [W3-1:0] re3;
  logic signed [W3-1:0] im3;
  logic signed [W3-1:0] re3t;
  logic signed [W3-1:0] im3t;

  dvr_fft_butterfly #(
      .DELAY(32),
      .IN_W (SAMPLE_W),
      .OUT_W(W1)
  ) butterfly1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (in_fire),
      .in_re    (samples.data.re),
      .in_im    (samples.data.im),
      .out_valid(valid1),
      .out_re   (re1),
      .out_im   (im1)
  );

  dvr_fft_rotate_j #(
      .WIDTH(W1),
      .MASK (6'b110000)
  ) rotate1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (valid1),
      .in_re    (re1),
      .in_im    (im1),
      .out_valid(valid1j),
      .out_re   (re1j),
      .out_im   (im1j)
  );

  dvr_fft_butterfly #(
      .DELAY(16),
      .IN_W (W1),
      .OUT_W(W2)
  ) butterfly2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (valid1j),
      .in_re    (re1j),
      .in_im    (im1j),
      .out_valid(valid2),
      .out_re   (re2),
      .out_im   (im2)
  );

  dvr_fft_rotate_w8 #(
      .IN_W      (W2),
      .IN_FRAC   (0),
      .OUT_W     (W2R),
      .OUT_FRAC  (FRAC),
      .ENABLE_BIT(3),
      .LOW_BIT   (5),
      .HIGH_BIT  (4)
  ) rotate2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (valid2),
      .in_re    (re2),
      .in_im    (im2),
      .out_valid(valid2w),
      .out_re   (re2w),
      .out_im   (im2w)
  );

  dvr_fft_butterfly #(
      .DELAY(8),
      .IN_W (W2R),
      .OUT_W(W3)
  ) butterfly3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (valid2w),
      .in_re    (re2w),
      .in_im    (im2w),
      .out_valid(valid3),
      .out_re   (re3),
      .out_im   (im3)
  );

  // Table twiddle between the halves
  dvr_fft_twiddle #(
      .WIDTH(W3)
  ) twiddle (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (valid3),
      .in_re    (re3),
      .in_im    (im3),
      .out_valid(valid3t),
      .out_re   (re3t),
      .out_im   (im3t)
  );

  // Second radix-8 half
  logic valid4;
  logic valid4j;
  logic valid5;
  logic valid5w;
  logic valid6;
  logic signed [W4-1:0] re4;
  logic signed [W4-1:0] im4;
  logic signed [W4-1:0] re4j;
  logic signed [W4-1:0] im4j;
  logic signed [W5-1:0] re5;
  logic signed [W5-1:0] im5;
  logic signed [W5-1:0] re5w;
  logic signed [W5-1:0] im5w;
  logic signed [W6-1:0] re6;
  logic signed [W6-1:0] im6;

  dvr_fft_butterfly #(
      .DELAY(4),
      .IN_W (W3),
      .OUT_W(W4)
  ) butterfly4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (valid3t),
      .in_re    (re3t),
      .in_im    (im3t),
      .out_valid(valid4),
      .out_re   (re4),
      .out_im   (im4)
  );

  dvr_fft_rotate_j #(
      .WIDTH(W4),
      .MASK (6'b000110)
  ) rotate4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (valid4),
      .in_re    (re4),
      .in_im    (im4),
      .out_valid(valid4j),
      .out_re   (re4j),
      .out_im   (im4j)
  );

  dvr_fft_butterfly #(
      .DELAY(2),
      .IN_W (W4),
      .OUT_W(W5)
  ) butterfly5 (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (valid4j),
      .in_re    (re4j),
      .in_im    (im4j),
      .out_valid(valid5),
      .out_re   (re5),
      .out_im   (im5)
  );

  dvr_fft_rotate_w8 #(
      .IN_W      (W5),
      .IN_FRAC   (FRAC),
      .OUT_W     (W5),
      .OUT_FRAC  (FRAC),
      .ENABLE_BIT(0),
      .LOW_BIT   (2),
      .HIGH_BIT  (1)
  ) rotate5 (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (valid5),
      .in_re    (re5),
      .in_im    (im5),
      .out_valid(valid5w),
      .out_re   (re5w),
      .out_im   (im5w)
  );

  dvr_fft_butterfly #(
      .DELAY(1),
      .IN_W (W5),
      .OUT_W(W6)
  ) butterfly6 (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (valid5w),
      .in_re    (re5w),
      .in_im    (im5w),
      .out_valid(valid6),
      .out_re   (re6),
      .out_im   (im6)
  );

  dvr_fft_scale #(
      .WIDTH(W6),
      .FRAC (FRAC)
  ) scale (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .in_valid      (valid6),
      .in_re         (re6),
      .in_im         (im6),
      .queue_tag     (queue_tag[queue_read]),
      .queue_exponent(queue_exponent[queue_read]),
      .queue_pop     (queue_pop),
      .spectrum      (spectrum),
      .overflow_event(overflow_event),
      .overflow_count(overflow_count)
  );

endmodule
