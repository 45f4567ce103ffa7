// Radix-2 butterfly with a single-path delay feedback store
module dvr_fft_butterfly #(
    parameter int DELAY = 32,
    parameter int IN_W  = 12,
    parameter int OUT_W = 14
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    enable,
    input  logic                    in_valid,
    input  logic signed [ IN_W-1:0] in_re,
    input  logic signed [ IN_W-1:0] in_im,
    output logic                    out_valid,
    output logic signed [OUT_W-1:0] out_re,
    output logic signed [OUT_W-1:0] out_im
);

  // A one-sample delay still gets two slots, so the pointers can wrap on
  // their own width at every size.
  localparam int PTR_W = (DELAY > 1) ? $clog2(DELAY) : 1;
  localparam int SLOTS = 2 ** PTR_W;
  localparam int COUNT_W = $clog2(2 * DELAY);

  logic signed [OUT_W-1:0] store_re[SLOTS];
  logic signed [OUT_W-1:0] store_im[SLOTS];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] count;
  logic [PTR_W:0] pending;

  logic second_half;
  logic pair;
  logic drain;
  logic read;
  logic signed [OUT_W-1:0] wide_re;
  logic signed [OUT_W-1:0] wide_im;
  logic signed [OUT_W-1:0] head_re;
  logic signed [OUT_W-1:0] head_im;
  logic signed [OUT_W-1:0] write_re;
  logic signed [OUT_W-1:0] write_im;

  assign second_half = count[COUNT_W-1];
  assign pair = in_valid && second_half;
  assign drain = pending != '0;
  assign read = pair || drain;

  assign wide_re = OUT_W'(in_re);
  assign wide_im = OUT_W'(in_im);
  assign head_re = store_re[read_ptr];
  assign head_im = store_im[read_ptr];

  // First half is stored, second half stores the difference
  assign write_re = second_half ? head_re - wide_re : wide_re;
  assign write_im = second_half ? head_im - wide_im : wide_im;

  always_ff @(posedge clk) begin
    if (enable && in_valid) begin
      store_re[write_ptr] <= write_re;
      store_im[write_ptr] <= write_im;
    end
  end

  // Sums leave with the second half. The stored differences leave on any
  // later cycle, with or without input, so the last burst drains by itself.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      write_ptr <= '0;
      read_ptr <= '0;
      pending <= '0;
      out_valid <= 1'b0;
    end else if (enable) begin
      if (in_valid) begin
        count <= count + 1'b1;
        write_ptr <= write_ptr + 1'b1;
      end
      if (read) read_ptr <= read_ptr + 1'b1;
      if (pair && count == '1) pending <= (PTR_W + 1)'(DELAY);
      else if (drain) pending <= pending - 1'b1;
      out_valid <= read;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && read) begin
      out_re <= pair ? head_re + wide_re : head_re;
      out_im <= pair ? head_im + wide_im : head_im;
    end
  end

endmodule
