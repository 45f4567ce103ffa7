// Base-2 logarithm of an unsigned value in units of 1/32, two cycles of latency
module dvr_agc_det_log2 #(
    parameter int IN_W  = 32,
    parameter int OUT_W = $clog2(IN_W) + 6
) (
    input  logic             clk,
    input  logic             in_valid,
    input  logic [ IN_W-1:0] in_data,
    output logic [OUT_W-1:0] out_log
);

  localparam int FRAC_W = 5;
  localparam int MANT_W = 6;
  localparam int POS_W = $clog2(IN_W);
  localparam int PAD_W = IN_W + MANT_W;

  // round(32 log2(1 + (i + 0.5) / 64))
  localparam logic [FRAC_W:0] FRACTION[64] = '{
      6'd0,
      6'd1,
      6'd2,
      6'd2,
      6'd3,
      6'd4,
      6'd4,
      6'd5,
      6'd6,
      6'd6,
      6'd7,
      6'd8,
      6'd8,
      6'd9,
      6'd9,
      6'd10,
      6'd11,
      6'd11,
      6'd12,
      6'd12,
      6'd13,
      6'd13,
      6'd14,
      6'd14,
      6'd15,
      6'd15,
      6'd16,
      6'd17,
      6'd17,
      6'd18,
      6'd18,
      6'd18,
      6'd19,
      6'd19,
      6'd20,
      6'd20,
      6'd21,
      6'd21,
      6'd22,
      6'd22,
      6'd23,
      6'd23,
      6'd24,
      6'd24,
      6'd24,
      6'd25,
      6'd25,
      6'd26,
      6'd26,
      6'd26,
      6'd27,
      6'd27,
      6'd28,
      6'd28,
      6'd28,
      6'd29,
      6'd29,
      6'd30,
      6'd30,
      6'd30,
      6'd31,
      6'd31,
      6'd31,
      6'd32
  };

  logic [ POS_W-1:0] lead;
  /* verilator lint_off UNUSEDSIGNAL */  // only the bits below the leading one are kept
  logic [ PAD_W-1:0] padded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ POS_W-1:0] lead_q;
  logic [MANT_W-1:0] mantissa_q;

  // Leading one
  always_comb begin
    lead = '0;
    for (int i = 0; i < IN_W; i++) begin
      if (in_data[i]) lead = POS_W'(i);
    end
  end

  assign padded = {in_data, {MANT_W{1'b0}}} >> lead;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      lead_q <= lead;
      mantissa_q <= padded[MANT_W-1:0];
    end
  end

  // Integer part and table fraction
  always_ff @(posedge clk) begin
    out_log <= OUT_W'({lead_q, {FRAC_W{1'b0}}}) + OUT_W'(FRACTION[mantissa_q]);
  end

endmodule
