// General W64 twiddle multiply between the two radix-8 halves.
// The table is indexed by the stream position after the third butterfly.
// Products are registered with the rounding offset already added to one of
// each pair, then summed and shifted back to WIDTH bits, rounded half up.
module dvr_fft_twiddle #(
    parameter int WIDTH = 19
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    enable,
    input  logic                    in_valid,
    input  logic signed [WIDTH-1:0] in_re,
    input  logic signed [WIDTH-1:0] in_im,
    output logic                    out_valid,
    output logic signed [WIDTH-1:0] out_re,
    output logic signed [WIDTH-1:0] out_im
);

  localparam int COEF_W = 16;
  localparam int COEF_FRAC = 14;
  localparam int PRODUCT_W = WIDTH + COEF_W;
  localparam logic signed [PRODUCT_W-1:0] HALF = PRODUCT_W'(1) <<< (COEF_FRAC - 1);
  localparam int STAGES = 3;

  logic [5:0] position;
  logic [STAGES-1:0] valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position <= '0;
      valid <= '0;
    end else if (enable) begin
      if (in_valid) position <= position + 1'b1;
      valid <= {valid[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid[STAGES-1];

  // Table lookup
  logic signed [COEF_W-1:0] table_re;
  logic signed [COEF_W-1:0] table_im;
  logic signed [COEF_W-1:0] coef_re;
  logic signed [COEF_W-1:0] coef_im;
  logic signed [ WIDTH-1:0] data_re;
  logic signed [ WIDTH-1:0] data_im;

  dvr_fft_twiddle_rom rom (
      .position(position),
      .coef_re (table_re),
      .coef_im (table_im)
  );

  always_ff @(posedge clk) begin
    if (enable) begin
      data_re <= in_re;
      data_im <= in_im;
      coef_re <= table_re;
      coef_im <= table_im;
    end
  end

  // Products
  logic signed [PRODUCT_W-1:0] re_re;
  logic signed [PRODUCT_W-1:0] im_im;
  logic signed [PRODUCT_W-1:0] re_im;
  logic signed [PRODUCT_W-1:0] im_re;

  always_ff @(posedge clk) begin
    if (enable) begin
      re_re <= data_re * coef_re + HALF;
      im_im <= data_im * coef_im;
      re_im <= data_re * coef_im + HALF;
      im_re <= data_im * coef_re;
    end
  end

  // Sum and round
  /* verilator lint_off UNUSEDSIGNAL */  // rounded-off fraction and sign copies
  logic signed [PRODUCT_W-1:0] sum_re;
  logic signed [PRODUCT_W-1:0] sum_im;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sum_re = re_re - im_im;
  assign sum_im = re_im + im_re;

  always_ff @(posedge clk) begin
    if (enable) begin
      out_re <= sum_re[COEF_FRAC+:WIDTH];
      out_im <= sum_im[COEF_FRAC+:WIDTH];
    end
  end

endmodule
