// Sample set capture by the strobe rule. Every chain holds the I and Q of its
// own latest strobe, and a strobe of the reference chain (the lowest enabled
// one) takes a set one cycle later, so chains skewed by a cycle either way
// land in the same set. A reference strobe less than 3 cycles after the last
// accepted one is dropped and reported.
module dvr_fe_strobe
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   restart,
    input  logic    [NUM_CHAINS-1:0]               chain_mask,
    input  logic    [NUM_CHAINS-1:0]               adc_valid,
    input  logic    [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_i,
    input  logic    [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_q,
    output logic                                   set_valid,
    output sample_t [NUM_CHAINS-1:0]               set_data,
    output logic                                   drop_inc
);

  localparam logic [1:0] GAP_MIN = 2'(CYCLES_PER_SAMPLE);

  logic [NUM_CHAINS-1:0] reference;
  logic reference_strobe;
  logic accept;
  logic drop;
  logic [1:0] since;
  logic take;
  sample_t [NUM_CHAINS-1:0] held;

  // Reference chain and gap rule
  assign reference = chain_mask & (~chain_mask + NUM_CHAINS'(1));
  assign reference_strobe = |(adc_valid & reference) && !restart;
  assign accept = reference_strobe && since == GAP_MIN;
  assign drop = reference_strobe && since != GAP_MIN;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      since <= GAP_MIN;
    end else if (accept) begin
      since <= 2'd1;
    end else if (since != GAP_MIN) begin
      since <= since + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take <= 1'b0;
      set_valid <= 1'b0;
      drop_inc <= 1'b0;
    end else begin
      take <= accept;
      set_valid <= take && !restart;
      drop_inc <= drop;
    end
  end

  // Per-chain hold and set capture
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain
    sample_t latest;

    assign latest = adc_valid[c] ? '{re: adc_i[c], im: adc_q[c]} : held[c];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held[c] <= '0;
      end else begin
        held[c] <= latest;
      end
    end

    always_ff @(posedge clk) begin
      if (take) begin
        set_data[c] <= chain_mask[c] ? latest : '0;
      end
    end
  end

endmodule
