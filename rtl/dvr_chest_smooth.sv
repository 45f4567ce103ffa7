// Frequency-domain smoothing of the channel estimate. Raw estimates arrive
// in ascending subcarrier order, have their stream's cyclic-shift ramp taken
// out and are stored. We then sweep a five-entry window over the store, once
// around each pilot and once across all subcarriers, and for every wanted
// centre form the weighted mean, put the ramp back and hand the matrix on.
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
    input  logic                                    raw_valid,
    input  logic  [            5:0]                 raw_position,
    input  chan_t [NUM_STREAMS-1:0][NUM_CHAINS-1:0] raw_data,
    input  logic                                    start,
    input  logic                                    credit,
    output logic                                    take,
    output logic                                    out_valid,
    output logic  [            5:0]                 out_position,
    output chan_t [NUM_STREAMS-1:0][NUM_CHAINS-1:0] out_data,
    output logic                                    busy
);

  localparam int POSITIONS = NUM_USED_SC;
  localparam int V_W = CH_W + 1;
  localparam int ROT_IN_W = V_W + 1;
  localparam int COEF_W = 16;
  localparam int ROT_FRAC = 14;
  localparam int SUM_W = V_W + 4;
  localparam int RECIP_W = 16;
  localparam int TAPS = 5;
  localparam int STORE_W = NUM_STREAMS * NUM_CHAINS * 2 * V_W;
  localparam int CURSOR_W = 7;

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

  // Ascending positions of the pilots k = -21, -7, 7, 21
  localparam logic [5:0] PILOT_ASC[4] = '{6'd5, 6'd19, 6'd32, 6'd46};

  typedef logic signed [V_W-1:0] value_t;
  typedef value_t [NUM_STREAMS-1:0][NUM_CHAINS-1:0][1:0] vmatrix_t;

  function automatic logic signed [6:0] position_k(input logic [5:0] position);
    return position < 6'd26 ? 7'(position) - 7'sd26 : 7'(position) - 7'sd25;
  endfunction

  function automatic logic [3:0] ramp_index(input logic [5:0] position, input logic [1:0] stream,
                                            input logic invert);
    logic signed [9:0] product;
    product = 10'(position_k(position)) * 10'(SHIFT_QUARTER[stream]);
    return invert ? 4'(-product) : 4'(product);
  endfunction

  function automatic logic is_pilot(input logic [5:0] position);
    return position == PILOT_ASC[0] || position == PILOT_ASC[1] || position == PILOT_ASC[2] ||
        position == PILOT_ASC[3];
  endfunction

  // Output order: pilots 0 to 3, then data in ascending order
  function automatic logic [5:0] output_position(input logic [5:0] position);
    logic [5:0] below;
    below = '0;
    for (int p = 0; p < 4; p++) begin
      if (position == PILOT_ASC[p]) return 6'(p);
      if (position > PILOT_ASC[p]) below = below + 1'b1;
    end
    return position - below + 6'd4;
  endfunction

  // Shared rotation, ramp out on the way in and back in on the way out
  logic rotate_sweep;
  logic signed [ROT_IN_W-1:0] rot_re[NUM_STREAMS][NUM_CHAINS];
  logic signed [ROT_IN_W-1:0] rot_im[NUM_STREAMS][NUM_CHAINS];
  logic [3:0] rot_index[NUM_STREAMS];
  logic signed [ROT_IN_W+COEF_W:0] rot_out_re[NUM_STREAMS][NUM_CHAINS];
  logic signed [ROT_IN_W+COEF_W:0] rot_out_im[NUM_STREAMS][NUM_CHAINS];
  logic rot_valid;
  logic rot_is_sweep;
  logic [5:0] rot_position;
  logic [5:0] rot_position_in;
  logic rot_valid_in;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        logic signed [COEF_W-1:0] cos_value;
        logic signed [COEF_W-1:0] sin_value;
        cos_value = COS_TABLE[rot_index[s]];
        sin_value = SIN_TABLE[rot_index[s]];
        rot_out_re[s][c] <= (ROT_IN_W + COEF_W + 1)'(rot_re[s][c] * cos_value) -
            (ROT_IN_W + COEF_W + 1)'(rot_im[s][c] * sin_value) + (1 <<< (ROT_FRAC - 1));
        rot_out_im[s][c] <= (ROT_IN_W + COEF_W + 1)'(rot_re[s][c] * sin_value) +
            (ROT_IN_W + COEF_W + 1)'(rot_im[s][c] * cos_value) + (1 <<< (ROT_FRAC - 1));
      end
    end
    rot_position <= rot_position_in;
    rot_is_sweep <= rotate_sweep;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) rot_valid <= 1'b0;
    else rot_valid <= rot_valid_in;
  end

  // Raw estimates into the store
  vmatrix_t store_in;
  logic store_write;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        store_in[s][c][0] = V_W'(rot_out_re[s][c] >>> ROT_FRAC);
        store_in[s][c][1] = V_W'(rot_out_im[s][c] >>> ROT_FRAC);
      end
    end
  end

  assign store_write = rot_valid && !rot_is_sweep;

  // Sweeps: four around the pilots, then one across every position
  typedef enum logic [1:0] {
    SWEEP_IDLE,
    SWEEP_PILOT,
    SWEEP_DATA
  } sweep_e;

  sweep_e sweep;
  logic [1:0] pilot_number;
  logic signed [CURSOR_W-1:0] cursor;
  logic signed [CURSOR_W-1:0] cursor_end;
  logic signed [CURSOR_W-1:0] centre;
  logic cursor_in_range;
  logic produce;
  logic step;

  assign centre = cursor - CURSOR_W'(2);
  assign cursor_in_range = cursor >= 0 && cursor < $signed(CURSOR_W'(POSITIONS));
  assign produce = sweep == SWEEP_PILOT ? cursor == cursor_end : (centre >= 0 && !is_pilot(
      centre[5:0]
  ));
  assign step = sweep != SWEEP_IDLE && (!produce || credit);
  assign take = step && produce;

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      sweep <= SWEEP_IDLE;
      pilot_number <= '0;
      cursor <= '0;
      cursor_end <= '0;
    end else if (start) begin
      sweep <= SWEEP_PILOT;
      pilot_number <= '0;
      cursor <= CURSOR_W'(PILOT_ASC[0]) - CURSOR_W'(2);
      cursor_end <= CURSOR_W'(PILOT_ASC[0]) + CURSOR_W'(2);
    end else if (step) begin
      if (cursor != cursor_end) begin
        cursor <= cursor + 1'b1;
      end else if (sweep == SWEEP_PILOT && pilot_number != 2'd3) begin
        pilot_number <= pilot_number + 1'b1;
        cursor <= CURSOR_W'(PILOT_ASC[pilot_number+1'b1]) - CURSOR_W'(2);
        cursor_end <= CURSOR_W'(PILOT_ASC[pilot_number+1'b1]) + CURSOR_W'(2);
      end else if (sweep == SWEEP_PILOT) begin
        sweep <= SWEEP_DATA;
        cursor <= -CURSOR_W'(2);
        cursor_end <= CURSOR_W'(POSITIONS + 1);
      end else begin
        sweep <= SWEEP_IDLE;
      end
    end
  end

  // Store, read with two cycles of latency
  logic [STORE_W-1:0] store_read;

  dvr_ram_2p #(
      .WIDTH  (STORE_W),
      .DEPTH  (POSITIONS),
      .OUT_REG(1'b1)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(store_write),
      .wr_addr(rot_position),
      .wr_data(store_in),
      .rd_en(step && cursor_in_range),
      .rd_addr(cursor[5:0]),
      .rd_data(store_read)
  );

  typedef struct packed {
    logic       valid;
    logic       in_range;
    logic       produce;
    logic [5:0] centre;
  } window_step_t;

  window_step_t step_pipe[2];

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      step_pipe[0].valid <= 1'b0;
      step_pipe[1].valid <= 1'b0;
    end else begin
      step_pipe[0] <= '{
          valid: step,
          in_range: cursor_in_range,
          produce: produce,
          centre: centre[5:0]
      };
      step_pipe[1] <= step_pipe[0];
    end
  end

  // Window, newest entry at the top
  vmatrix_t window[TAPS];
  logic [TAPS-1:0] window_valid;
  logic window_produce;
  logic [5:0] window_centre;

  always_ff @(posedge clk) begin
    if (step_pipe[1].valid) begin
      for (int j = 0; j < TAPS - 1; j++) window[j] <= window[j+1];
      window[TAPS-1] <= store_read;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      window_valid   <= '0;
      window_produce <= 1'b0;
    end else begin
      window_produce <= step_pipe[1].valid && step_pipe[1].produce;
      if (step_pipe[1].valid) window_valid <= {step_pipe[1].in_range, window_valid[TAPS-1:1]};
    end
  end

  always_ff @(posedge clk) begin
    if (step_pipe[1].valid) window_centre <= step_pipe[1].centre;
  end

  // Weighted sum, weights 1 2 1 or 1 2 2 2 1
  logic [1:0] weight[TAPS];
  logic [3:0] weight_total;
  logic signed [SUM_W-1:0] sum[NUM_STREAMS][NUM_CHAINS][2];
  logic [3:0] sum_total;
  logic sum_valid;
  logic [5:0] sum_centre;

  always_comb begin
    weight[0] = five_taps ? 2'd1 : 2'd0;
    weight[1] = five_taps ? 2'd2 : 2'd1;
    weight[2] = 2'd2;
    weight[3] = five_taps ? 2'd2 : 2'd1;
    weight[4] = five_taps ? 2'd1 : 2'd0;
    weight_total = '0;
    for (int j = 0; j < TAPS; j++) begin
      if (window_valid[j]) weight_total = weight_total + 4'(weight[j]);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        for (int part = 0; part < 2; part++) begin
          logic signed [SUM_W-1:0] total;
          total = '0;
          for (int j = 0; j < TAPS; j++) begin
            if (window_valid[j] && weight[j] == 2'd1) total = total + SUM_W'(window[j][s][c][part]);
            if (window_valid[j] && weight[j] == 2'd2)
              total = total + (SUM_W'(window[j][s][c][part]) <<< 1);
          end
          sum[s][c][part] <= total;
        end
      end
    end
    sum_total  <= weight_total;
    sum_centre <= window_centre;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) sum_valid <= 1'b0;
    else sum_valid <= window_produce;
  end

  // Mean by a reciprocal of the weight total, rounded half up
  function automatic logic [RECIP_W-1:0] recip(input logic [3:0] total);
    case (total)
      4'd3: return RECIP_W'(21845);
      4'd4: return RECIP_W'(16384);
      4'd5: return RECIP_W'(13107);
      4'd7: return RECIP_W'(9362);
      4'd8: return RECIP_W'(8192);
      default: return '0;
    endcase
  endfunction

  logic signed [ROT_IN_W-1:0] mean[NUM_STREAMS][NUM_CHAINS][2];
  logic mean_valid;
  logic [5:0] mean_centre;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        for (int part = 0; part < 2; part++) begin
          logic signed [SUM_W+RECIP_W:0] scaled;
          scaled = (SUM_W + RECIP_W + 1)'(sum[s][c][part]) *
              (SUM_W + RECIP_W + 1)'({1'b0, recip(sum_total)}) + (1 <<< (RECIP_W - 1));
          mean[s][c][part] <= ROT_IN_W'(scaled >>> RECIP_W);
        end
      end
    end
    mean_centre <= sum_centre;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) mean_valid <= 1'b0;
    else mean_valid <= sum_valid;
  end

  // Rotation input
  assign rotate_sweep = !raw_valid;
  assign rot_valid_in = raw_valid || mean_valid;
  assign rot_position_in = raw_valid ? raw_position : mean_centre;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      rot_index[s] = raw_valid ? ramp_index(raw_position, 2'(s), 1'b0) :
          ramp_index(mean_centre, 2'(s), 1'b1);
      for (int c = 0; c < NUM_CHAINS; c++) begin
        rot_re[s][c] = raw_valid ? ROT_IN_W'(raw_data[s][c].re) : mean[s][c][0];
        rot_im[s][c] = raw_valid ? ROT_IN_W'(raw_data[s][c].im) : mean[s][c][1];
      end
    end
  end

  // Saturate and hand on
  function automatic logic signed [CH_W-1:0] saturate(input logic signed [ROT_IN_W+COEF_W:0] value);
    logic signed [ROT_IN_W+COEF_W-ROT_FRAC:0] whole;
    whole = (ROT_IN_W + COEF_W - ROT_FRAC + 1)'(value >>> ROT_FRAC);
    if (whole > (ROT_IN_W + COEF_W - ROT_FRAC + 1)'(2 ** (CH_W - 1) - 1))
      return CH_W'(2 ** (CH_W - 1) - 1);
    if (whole < -(ROT_IN_W + COEF_W - ROT_FRAC + 1)'(2 ** (CH_W - 1)))
      return CH_W'(-(2 ** (CH_W - 1)));
    return CH_W'(whole);
  endfunction

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        out_data[s][c].re = saturate(rot_out_re[s][c]);
        out_data[s][c].im = saturate(rot_out_im[s][c]);
      end
    end
  end

  assign out_valid = rot_valid && rot_is_sweep;
  assign out_position = output_position(rot_position);
  assign busy = sweep != SWEEP_IDLE || step_pipe[0].valid || step_pipe[1].valid || window_produce ||
      sum_valid || mean_valid || rot_valid;

endmodule
