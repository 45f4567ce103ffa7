// One-set drop or repeat on the derotated stream. A command is taken by the
// next set to arrive: a drop leaves that set out, an insert sends it twice on
// consecutive cycles.
module dvr_fe_slip
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     in_valid,
    input  sample_t [NUM_CHAINS-1:0] in_data,
    input  logic                     slip_valid,
    input  logic                     slip_insert,
    output logic                     slip_ack,
    output logic                     out_valid,
    output logic                     out_repeat,
    output sample_t [NUM_CHAINS-1:0] out_data
);

  logic repeat_next;

  assign slip_ack = in_valid && slip_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid   <= 1'b0;
      out_repeat  <= 1'b0;
      repeat_next <= 1'b0;
    end else begin
      out_valid   <= (in_valid && !(slip_valid && !slip_insert)) || repeat_next;
      out_repeat  <= repeat_next;
      repeat_next <= slip_ack && slip_insert;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) out_data <= in_data;
  end

endmodule
