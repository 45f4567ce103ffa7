// Frequency-domain smoothing of the channel estimate, one step per raw
// estimate. Each raw matrix has its stream's cyclic-shift ramp taken out and
// is shifted into a five-entry window. On a producing step we form the
// weighted mean around the centre, put the ramp back and hand the matrix on.
// The ramp multipliers serve both directions, so a mean that meets a raw
// estimate waits one cycle. Stream 0 has no ramp and bypasses them.
module dvr_chest_smooth
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS  = MAX_CHAINS,
    parameter int NUM_STREAMS = MAX_STREAMS
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    cancel,
    input  logic                                    five_taps,
    input  logic                                    single,
    input  logic                                    in_valid,
    input  logic                                    in_present,
    input  logic                                    in_restart,
    input  logic                                    in_produce,
    input  logic  [            5:0]                 in_place,
    input  logic  [            5:0]                 in_beat,
    input  chan_t [NUM_STREAMS-1:0][NUM_CHAINS-1:0] in_data,
    output logic                                    out_valid,
    output logic  [            5:0]                 out_beat,
    output chan_t [NUM_STREAMS-1:0][NUM_CHAINS-1:0] out_data
);

  localparam int V_W = CH_W + 1;
  localparam int ROT_IN_W = V_W + 1;
  localparam int COEF_W = 16;
  localparam int ROT_FRAC = 14;
  localparam int ROT_W = ROT_IN_W + COEF_W + 1;
  localparam int SUM_W = V_W + 4;
  localparam int RECIP_W = 16;
  localparam int TAPS = 5;

  // cos and sin of m / 16 of a turn, Q2.14
  localparam logic signed [COEF_W-1:0] COS_TABLE[16] = '{
      16384,
      15137,
      11585,
      6270,
      0,
      -6270,
      -11585,
      -15137,
      -16384,
      -15137,
      -11585,
      -6270,
      0,
      6270,
      11585,
      15137
  };
  localparam logic signed [COEF_W-1:0] SIN_TABLE[16] = '{
      0,
      6270,
      11585,
      15137,
      16384,
      15137,
      11585,
      6270,
      0,
      -6270,
      -11585,
      -15137,
      -16384,
      -15137,
      -11585,
      -6270
  };

  // Stream shift / 4 for the shifts 0, -8, -4 and -12
  localparam logic signed [2:0] SHIFT_QUARTER[MAX_STREAMS] = '{3'sd0, -3'sd2, -3'sd1, -3'sd3};

  typedef logic signed [V_W-1:0] value_t;
  typedef value_t [NUM_STREAMS-1:0][NUM_CHAINS-1:0][1:0] vmatrix_t;
  typedef logic signed [ROT_IN_W-1:0] mean_t[NUM_STREAMS][NUM_CHAINS][2];

  function automatic logic signed [6:0] place_k(input logic [5:0] place);
    return place < 6'd26 ? 7'(place) - 7'sd26 : 7'(place) - 7'sd25;
  endfunction

  function automatic logic [3:0] ramp_index(input logic [5:0] place, input logic [1:0] stream,
                                            input logic invert);
    logic signed [9:0] product;
    product = 10'(place_k(place)) * 10'(SHIFT_QUARTER[stream]);
    return invert ? 4'(-product) : 4'(product);
  endfunction

  function automatic logic signed [CH_W-1:0] clamp(input logic signed [ROT_W-ROT_FRAC-1:0] value);
    if (value > (ROT_W - ROT_FRAC)'(2 ** (CH_W - 1) - 1)) return CH_W'(2 ** (CH_W - 1) - 1);
    if (value < -(ROT_W - ROT_FRAC)'(2 ** (CH_W - 1))) return CH_W'(-(2 ** (CH_W - 1)));
    return CH_W'(value);
  endfunction

  logic [5:0] half;

  assign half = five_taps ? 6'd2 : 6'd1;

  // Ramp stage, raw estimates first
  mean_t mean;
  logic mean_pending;
  logic [5:0] mean_centre;
  logic [5:0] mean_beat;
  logic raw_go;
  logic mean_go;

  assign raw_go  = in_valid && in_present;
  assign mean_go = mean_pending && (!raw_go || single);

  logic signed [ROT_W-1:0] rot_re[NUM_STREAMS][NUM_CHAINS];
  logic signed [ROT_W-1:0] rot_im[NUM_STREAMS][NUM_CHAINS];
  chan_t [NUM_CHAINS-1:0] direct_raw;
  logic signed [ROT_IN_W-1:0] direct_mean_re[NUM_CHAINS];
  logic signed [ROT_IN_W-1:0] direct_mean_im[NUM_CHAINS];

  always_ff @(posedge clk) begin
    for (int s = 1; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        logic signed [ROT_IN_W-1:0] value_re;
        logic signed [ROT_IN_W-1:0] value_im;
        logic signed [  COEF_W-1:0] cos_value;
        logic signed [    COEF_W:0] coef_sum;
        logic signed [    COEF_W:0] coef_diff;
        logic        [         3:0] index;
        logic signed [  ROT_IN_W:0] value_sum;
        logic signed [     ROT_W:0] common;
        value_re = raw_go ? ROT_IN_W'(in_data[s][c].re) : mean[s][c][0];
        value_im = raw_go ? ROT_IN_W'(in_data[s][c].im) : mean[s][c][1];
        index = raw_go ? ramp_index(in_place, 2'(s), 1'b0) : ramp_index(mean_centre, 2'(s), 1'b1);
        cos_value = COS_TABLE[index];
        coef_sum = (COEF_W + 1)'(COS_TABLE[index]) + (COEF_W + 1)'(SIN_TABLE[index]);
        coef_diff = (COEF_W + 1)'(SIN_TABLE[index]) - (COEF_W + 1)'(COS_TABLE[index]);
        value_sum = (ROT_IN_W + 1)'(value_re) + (ROT_IN_W + 1)'(value_im);
        common = cos_value * value_sum;
        rot_re[s][c] <= ROT_W'(common - value_im * coef_sum) + (1 <<< (ROT_FRAC - 1));
        rot_im[s][c] <= ROT_W'(common + value_re * coef_diff) + (1 <<< (ROT_FRAC - 1));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (raw_go) direct_raw[c] <= in_data[0][c];
      if (mean_go) begin
        direct_mean_re[c] <= mean[0][c][0];
        direct_mean_im[c] <= mean[0][c][1];
      end
    end
  end

  typedef struct packed {
    logic       valid;
    logic       present;
    logic       restart;
    logic       produce;
    logic [5:0] centre;
    logic [5:0] beat;
  } step_t;

  step_t step;
  logic  rot_mean;

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      step.valid <= 1'b0;
      rot_mean   <= 1'b0;
    end else begin
      step <= '{
          valid: in_valid,
          present: in_present,
          restart: in_restart,
          produce: in_produce,
          centre: in_place - half,
          beat: in_beat
      };
      rot_mean <= mean_go;
    end
  end

  always_ff @(posedge clk) begin
    if (mean_go) out_beat <= mean_beat;
  end

  // Window of five, the four older entries kept and the newest straight from
  // the ramp stage
  vmatrix_t history[TAPS-1];
  logic [TAPS-2:0] history_valid;
  vmatrix_t window[TAPS];
  logic [TAPS-1:0] window_valid;

  always_comb begin
    for (int j = 0; j < TAPS - 1; j++) window[j] = history[j];
    for (int c = 0; c < NUM_CHAINS; c++) begin
      window[TAPS-1][0][c][0] = V_W'(direct_raw[c].re);
      window[TAPS-1][0][c][1] = V_W'(direct_raw[c].im);
    end
    for (int s = 1; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        window[TAPS-1][s][c][0] = V_W'(rot_re[s][c] >>> ROT_FRAC);
        window[TAPS-1][s][c][1] = V_W'(rot_im[s][c] >>> ROT_FRAC);
      end
    end
    window_valid = {step.present, step.restart ? (TAPS - 1)'(0) : history_valid};
  end

  always_ff @(posedge clk) begin
    if (step.valid) begin
      for (int j = 0; j < TAPS - 1; j++) history[j] <= window[j+1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) history_valid <= '0;
    else if (step.valid) history_valid <= window_valid[TAPS-1:1];
  end

  // Weighted sum, 1 2 2 2 1 around the middle tap or 1 2 1 behind the newest
  logic [1:0] weight[TAPS];
  logic [3:0] weight_total;
  logic signed [SUM_W-1:0] sum[NUM_STREAMS][NUM_CHAINS][2];
  logic [3:0] sum_total;
  logic sum_valid;
  logic [5:0] sum_centre;
  logic [5:0] sum_beat;

  always_comb begin
    weight[0] = five_taps ? 2'd1 : 2'd0;
    weight[1] = five_taps ? 2'd2 : 2'd0;
    weight[2] = five_taps ? 2'd2 : 2'd1;
    weight[3] = 2'd2;
    weight[4] = 2'd1;
    weight_total = '0;
    for (int j = 0; j < TAPS; j++) begin
      if (window_valid[j]) weight_total = weight_total + 4'(weight[j]);
    end
  end

  always_ff @(posedge clk) begin
    if (step.valid && step.produce) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          for (int part = 0; part < 2; part++) begin
            logic signed [SUM_W-1:0] total;
            total = '0;
            for (int j = 0; j < TAPS; j++) begin
              if (window_valid[j] && weight[j] == 2'd1)
                total = total + SUM_W'(window[j][s][c][part]);
              if (window_valid[j] && weight[j] == 2'd2)
                total = total + (SUM_W'(window[j][s][c][part]) <<< 1);
            end
            sum[s][c][part] <= total;
          end
        end
      end
      sum_total  <= weight_total;
      sum_centre <= step.centre;
      sum_beat   <= step.beat;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) sum_valid <= 1'b0;
    else sum_valid <= step.valid && step.produce;
  end

  // Mean by a reciprocal of the weight total, rounded half up. The
  // reciprocals 21845, 13107 and 9362 (2^16 / 3, / 5 and / 7) factor into
  // sums of two powers of two, so we take them as a few shifted adds rather
  // than a multiply.
  function automatic logic signed [SUM_W+RECIP_W:0] scale_by(input logic signed [SUM_W-1:0] value,
                                                             input logic [3:0] total);
    logic signed [SUM_W+RECIP_W:0] base;
    logic signed [SUM_W+RECIP_W:0] times_1111;
    logic signed [SUM_W+RECIP_W:0] times_1249;
    base = (SUM_W + RECIP_W + 1)'(value);
    times_1111 = (base + (base <<< 4)) + ((base + (base <<< 4)) <<< 8);
    times_1249 = (base + (base <<< 3)) + ((base + (base <<< 3)) <<< 9) + (base <<< 6);
    case (total)
      4'd3: return times_1111 + (times_1111 <<< 2);
      4'd4: return base <<< 14;
      4'd5: return times_1111 + (times_1111 <<< 1);
      4'd7: return times_1249 <<< 1;
      4'd8: return base <<< 13;
      default: return '0;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          for (int part = 0; part < 2; part++) begin
            logic signed [SUM_W+RECIP_W:0] scaled;
            scaled = scale_by(sum[s][c][part], sum_total) + (1 <<< (RECIP_W - 1));
            mean[s][c][part] <= ROT_IN_W'(scaled >>> RECIP_W);
          end
        end
      end
      mean_centre <= sum_centre;
      mean_beat   <= sum_beat;
    end
  end

  // A mean held back by a raw estimate leaves on the next cycle, before the
  // next mean arrives, because raw estimates are at least two cycles apart
  // unless the packet has a single stream.
  always_ff @(posedge clk) begin
    if (!rst_n || cancel) mean_pending <= 1'b0;
    else if (sum_valid) mean_pending <= 1'b1;
    else if (mean_go) mean_pending <= 1'b0;
  end

  // Saturate and hand on
  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      out_data[0][c].re = clamp((ROT_W - ROT_FRAC)'(direct_mean_re[c]));
      out_data[0][c].im = clamp((ROT_W - ROT_FRAC)'(direct_mean_im[c]));
    end
    for (int s = 1; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        out_data[s][c].re = single ? '0 : clamp((ROT_W - ROT_FRAC)'(rot_re[s][c] >>> ROT_FRAC));
        out_data[s][c].im = single ? '0 : clamp((ROT_W - ROT_FRAC)'(rot_im[s][c] >>> ROT_FRAC));
      end
    end
  end

  assign out_valid = rot_mean;

endmodule
