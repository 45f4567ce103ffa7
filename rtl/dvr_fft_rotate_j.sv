// Trivial -j twiddle, selected by two bits of the stream position
module dvr_fft_rotate_j #(
    parameter int WIDTH = 14,
    parameter logic [5:0] MASK = 6'b110000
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

  logic [5:0] position;
  logic rotate;

  assign rotate = (position & MASK) == MASK;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position  <= '0;
      out_valid <= 1'b0;
    end else if (enable) begin
      if (in_valid) position <= position + 1'b1;
      out_valid <= in_valid;
    end
  end

  // (a + jb)(-j) = b - ja
  always_ff @(posedge clk) begin
    if (enable && in_valid) begin
      out_re <= rotate ? in_im : in_re;
      out_im <= rotate ? -in_re : in_im;
    end
  end

endmodule
