// Mean post-detection SINR to the record's quarter-dB code
module dvr_pkt_ctrl_sinr
  import dvr_pkg::*;
#(
    parameter int NUM_STREAMS = 4
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    input  logic [      TAG_W-1:0]             in_tag,
    input  logic [NUM_STREAMS-1:0][SINR_W-1:0] in_sinr,
    output logic                               out_valid,
    output logic [      TAG_W-1:0]             out_tag,
    output logic [   STREAM_W-1:0]             out_stream,
    output logic [            7:0]             out_db
);

  // Code k is reached when 40 log10(v / 16) >= k - 0.5, so entry k - 1 holds
  // ceil(16 x 10^((k - 0.5) / 40)). A 16-bit mean tops out at code 144, and
  // values under 17 give code 0.
  localparam int NUM_STEPS = 144;
  localparam logic [SINR_W-1:0] STEP[NUM_STEPS] = '{
      16'd17,
      16'd18,
      16'd19,
      16'd20,
      16'd21,
      16'd22,
      16'd24,
      16'd25,
      16'd27,
      16'd28,
      16'd30,
      16'd32,
      16'd33,
      16'd35,
      16'd37,
      16'd40,
      16'd42,
      16'd44,
      16'd47,
      16'd50,
      16'd53,
      16'd56,
      16'd59,
      16'd62,
      16'd66,
      16'd70,
      16'd74,
      16'd78,
      16'd83,
      16'd88,
      16'd93,
      16'd99,
      16'd104,
      16'd111,
      16'd117,
      16'd124,
      16'd131,
      16'd139,
      16'd147,
      16'd156,
      16'd165,
      16'd175,
      16'd185,
      16'd196,
      16'd208,
      16'd220,
      16'd233,
      16'd247,
      16'd261,
      16'd277,
      16'd293,
      16'd311,
      16'd329,
      16'd349,
      16'd369,
      16'd391,
      16'd414,
      16'd439,
      16'd465,
      16'd492,
      16'd521,
      16'd552,
      16'd585,
      16'd619,
      16'd656,
      16'd695,
      16'd736,
      16'd780,
      16'd826,
      16'd875,
      16'd927,
      16'd981,
      16'd1040,
      16'd1101,
      16'd1166,
      16'd1235,
      16'd1309,
      16'd1386,
      16'd1468,
      16'd1555,
      16'd1647,
      16'd1745,
      16'd1848,
      16'd1958,
      16'd2074,
      16'd2196,
      16'd2327,
      16'd2464,
      16'd2610,
      16'd2765,
      16'd2929,
      16'd3102,
      16'd3286,
      16'd3481,
      16'd3687,
      16'd3905,
      16'd4137,
      16'd4382,
      16'd4642,
      16'd4917,
      16'd5208,
      16'd5516,
      16'd5843,
      16'd6189,
      16'd6556,
      16'd6945,
      16'd7356,
      16'd7792,
      16'd8254,
      16'd8743,
      16'd9261,
      16'd9809,
      16'd10391,
      16'd11006,
      16'd11658,
      16'd12349,
      16'd13081,
      16'd13856,
      16'd14677,
      16'd15547,
      16'd16468,
      16'd17443,
      16'd18477,
      16'd19572,
      16'd20731,
      16'd21960,
      16'd23261,
      16'd24639,
      16'd26099,
      16'd27646,
      16'd29284,
      16'd31019,
      16'd32857,
      16'd34804,
      16'd36866,
      16'd39050,
      16'd41364,
      16'd43815,
      16'd46411,
      16'd49161,
      16'd52074,
      16'd55160,
      16'd58428,
      16'd61890
  };

  // Streams one per cycle
  logic [NUM_STREAMS-1:0][SINR_W-1:0] held;
  logic [TAG_W-1:0] held_tag;
  logic [STREAM_W-1:0] stream;
  logic busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy   <= 1'b0;
      stream <= '0;
    end else if (in_valid) begin
      busy   <= 1'b1;
      stream <= '0;
    end else if (busy) begin
      busy   <= (32'(stream) != NUM_STREAMS - 1);
      stream <= stream + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      held     <= in_sinr;
      held_tag <= in_tag;
    end
  end

  // Compare stage
  logic [NUM_STEPS-1:0] above;
  logic compare_valid;
  logic [TAG_W-1:0] compare_tag;
  logic [STREAM_W-1:0] compare_stream;
  logic [SINR_W-1:0] value;

  assign value = held[stream];

  always_ff @(posedge clk) begin
    if (!rst_n) compare_valid <= 1'b0;
    else compare_valid <= busy;
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_STEPS; k++) above[k] <= (value >= STEP[k]);
    compare_tag    <= held_tag;
    compare_stream <= stream;
  end

  // Thermometer to count
  logic [7:0] count;

  always_comb begin
    count = '0;
    for (int k = 0; k < NUM_STEPS; k++) begin
      if (above[k]) count = 8'(k + 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= compare_valid;
  end

  always_ff @(posedge clk) begin
    out_tag    <= compare_tag;
    out_stream <= compare_stream;
    out_db     <= count;
  end

endmodule
