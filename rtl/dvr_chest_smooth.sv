// Frequency-domain smoothing of the channel estimate, one stream row at a
// time. A raw matrix lands with its stream 0 row straight into the window,
// and one rotator per chain takes the ramp out of the other rows on the
// following cycles. A producing step then sums and scales one mean row per
// cycle, rotates it back when the rotators are free, and the beat leaves once
// every row is in. The multiplier bank registers the rotators' products, so a
// rotated row lands a cycle after its rotation. The reads are paced by
// plan_ready, which keeps a reservation of the rotator cycles, and
// plan_can_wait tells whether a read may still be granted a cycle late.
module dvr_chest_smooth
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS  = MAX_CHAINS,
    parameter int NUM_STREAMS = MAX_STREAMS,
    parameter int LANDING     = 3,
    parameter int ROT_A_W     = CH_W + 3,
    parameter int ROT_B_W     = 17
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    cancel,
    input  logic                                    five_taps,
    input  logic  [       STREAM_W-1:0]             nss_m1,
    input  logic                                    plan_fire,
    input  logic                                    plan_produce,
    input  logic                                    plan_relaxed,
    output logic                                    plan_ready,
    output logic                                    plan_can_wait,
    input  logic                                    in_valid,
    input  logic                                    in_present,
    input  logic                                    in_restart,
    input  logic                                    in_produce,
    input  logic  [                5:0]             in_place,
    input  logic  [                5:0]             in_beat,
    input  chan_t [NUM_STREAMS-1:0][NUM_CHAINS-1:0] in_data,
    output logic                                    rotate_use,
    output logic signed [ROT_A_W-1:0]               rotate_a      [NUM_CHAINS][3],
    output logic signed [ROT_B_W-1:0]               rotate_b      [NUM_CHAINS][3],
    input  logic signed [ROT_A_W+ROT_B_W-1:0]       rotate_product[NUM_CHAINS][3],
    output logic                                    out_valid,
    output logic  [                5:0]             out_beat,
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
  localparam int ROW_W = $clog2(NUM_STREAMS);
  localparam int COUNT_W = ROW_W + 1;
  // Rotator cycles are reserved from the plan up to the last mean row
  localparam int RESERVE_W = LANDING + NUM_STREAMS + 2;
  localparam int MEAN_OFFSET = 3;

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

  // Stream shift / 4 is minus these, for the shifts 0, -8, -4 and -12
  localparam logic [1:0] QUARTER_SIZE[MAX_STREAMS] = '{2'd0, 2'd2, 2'd1, 2'd3};

  typedef logic signed [V_W-1:0] value_t;
  typedef value_t [NUM_CHAINS-1:0][1:0] vrow_t;
  typedef logic signed [ROT_IN_W-1:0] rot_value_t;
  typedef rot_value_t [NUM_CHAINS-1:0][1:0] operand_t;
  typedef logic signed [SUM_W-1:0] sum_value_t;
  typedef chan_t [NUM_CHAINS-1:0] crow_t;

  function automatic logic signed [6:0] place_k(input logic [5:0] place);
    return place < 6'd26 ? 7'(place) - 7'sd26 : 7'(place) - 7'sd25;
  endfunction

  // (k q) mod 16 with q = -size, by shifts and adds
  function automatic logic [3:0] ramp_index(input logic [5:0] place, input logic [ROW_W-1:0] row,
                                            input logic invert);
    logic [1:0] size;
    logic [3:0] k;
    logic [3:0] product;
    size = QUARTER_SIZE[STREAM_W'(row)];
    k = 4'(place_k(place));
    product = (size[0] ? k : 4'd0) + (size[1] ? {k[2:0], 1'b0} : 4'd0);
    return invert ? product : 4'(-product);
  endfunction

  function automatic logic signed [CH_W-1:0] clamp(input logic signed [ROT_W-ROT_FRAC-1:0] value);
    if (value > (ROT_W - ROT_FRAC)'(2 ** (CH_W - 1) - 1)) return CH_W'(2 ** (CH_W - 1) - 1);
    if (value < -(ROT_W - ROT_FRAC)'(2 ** (CH_W - 1))) return CH_W'(-(2 ** (CH_W - 1)));
    return CH_W'(value);
  endfunction

  logic [COUNT_W-1:0] rows;
  logic [5:0] half;

  assign rows = COUNT_W'(nss_m1) + 1'b1;
  assign half = five_taps ? 6'd2 : 6'd1;

  // Rotator reservations and the window hold after a producing step
  logic [RESERVE_W-1:0] reserved;
  logic [RESERVE_W-1:0] plan_mask;
  logic [COUNT_W-1:0] hold;

  always_comb begin
    logic [RESERVE_W-1:0] raw_rows;
    raw_rows = (RESERVE_W'(1) << (rows - 1'b1)) - 1'b1;
    plan_mask = raw_rows | (plan_produce && !plan_relaxed ? raw_rows << MEAN_OFFSET : '0);
  end

  assign plan_ready = hold == '0 && (reserved & (plan_mask << LANDING)) == '0;

  // A read granted a cycle late lands a cycle late, and nothing else is
  // planned while it waits, so its plan then meets the reservations shifted by one
  assign plan_can_wait = ((reserved >> 1) & (plan_mask << LANDING)) == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      reserved <= '0;
      hold <= '0;
    end else begin
      reserved <= (reserved >> 1) | (plan_fire ? plan_mask << (LANDING - 1) : '0);
      if (plan_fire && plan_produce) hold <= rows - 1'b1;
      else if (hold != '0) hold <= hold - 1'b1;
    end
  end

  // Raw rows: stream 0 goes in at landing, the others through the rotator
  // Stores are packed arrays, which synthesis keeps as plain registers
  crow_t [NUM_STREAMS-2:0] raw_hold;
  logic [5:0] raw_place;
  logic raw_active;
  logic [ROW_W-1:0] raw_row;
  logic raw_go;
  logic [ROW_W-1:0] raw_row_now;
  logic [5:0] raw_place_now;
  crow_t raw_operand;

  assign raw_go = (in_valid && rows > COUNT_W'(1)) || raw_active;
  assign raw_row_now = in_valid ? ROW_W'(1) : raw_row;
  assign raw_place_now = in_valid ? in_place : raw_place;
  always_comb begin
    raw_operand = in_data[1];
    for (int s = 1; s < NUM_STREAMS; s++) begin
      if (!in_valid && raw_row == ROW_W'(s)) raw_operand = raw_hold[s-1];
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int s = 1; s < NUM_STREAMS; s++) raw_hold[s-1] <= in_data[s];
      raw_place <= in_place;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      raw_active <= 1'b0;
      raw_row <= '0;
    end else if (raw_go) begin
      raw_active <= COUNT_W'(raw_row_now) + 1'b1 < rows;
      raw_row <= raw_row_now + 1'b1;
    end
  end

  // Mean rows 1 to N_ss - 1 first, row 0 last, one per cycle from L + 1
  logic mean_active;
  logic [ROW_W-1:0] mean_step;
  logic [5:0] mean_centre;
  logic [5:0] mean_beat;
  logic [ROW_W-1:0] mean_row;
  logic mean_last;

  assign mean_last = COUNT_W'(mean_step) == rows - 1'b1;
  assign mean_row  = mean_last ? '0 : mean_step + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      mean_active <= 1'b0;
      mean_step <= '0;
    end else if (in_valid && in_produce) begin
      mean_active <= 1'b1;
      mean_step <= '0;
    end else if (mean_active) begin
      mean_active <= !mean_last;
      mean_step <= mean_step + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_produce) begin
      mean_centre <= in_place - half;
      mean_beat   <= in_beat;
    end
  end

  // Shared rotator, one per chain. Raw rows go first, and a mean row waits in
  // its place until the rotators are free. A row lands from the registered
  // products on the cycle after its rotation.
  operand_t [NUM_STREAMS-2:0] mean_rows;
  logic [NUM_STREAMS-2:0][5:0] mean_centres;
  logic [NUM_STREAMS-1:0] pending;
  logic mean_rotate;
  logic [ROW_W-1:0] rotate_row;
  logic [5:0] rotate_centre;
  operand_t mean_value;
  logic signed [ROT_W-1:0] rot_re[NUM_CHAINS];
  logic signed [ROT_W-1:0] rot_im[NUM_CHAINS];
  vrow_t landed;
  logic land_raw;
  logic land_mean;
  logic [ROW_W-1:0] land_row;

  always_comb begin
    rotate_row = '0;
    for (int s = NUM_STREAMS - 1; s > 0; s--) if (pending[s]) rotate_row = ROW_W'(s);
  end

  assign mean_rotate = !raw_go && pending != '0;
  assign rotate_use  = raw_go || mean_rotate;

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      land_raw  <= 1'b0;
      land_mean <= 1'b0;
    end else begin
      land_raw  <= raw_go;
      land_mean <= mean_rotate;
    end
  end

  always_ff @(posedge clk) begin
    if (rotate_use) land_row <= raw_go ? raw_row_now : rotate_row;
  end

  always_comb begin
    mean_value = mean_rows[0];
    rotate_centre = mean_centres[0];
    for (int s = 2; s < NUM_STREAMS; s++) begin
      if (rotate_row == ROW_W'(s)) begin
        mean_value = mean_rows[s-1];
        rotate_centre = mean_centres[s-1];
      end
    end
  end

  always_comb begin
    logic [3:0] index;
    index = mean_rotate ? ramp_index(rotate_centre, rotate_row, 1'b1) :
        ramp_index(raw_place_now, raw_row_now, 1'b0);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      logic signed [ROT_IN_W-1:0] value_re;
      logic signed [ROT_IN_W-1:0] value_im;
      logic signed [  COEF_W-1:0] cos_value;
      logic signed [    COEF_W:0] coef_sum;
      logic signed [    COEF_W:0] coef_diff;
      logic signed [  ROT_IN_W:0] value_sum;
      logic signed [     ROT_W:0] common;
      value_re = mean_rotate ? mean_value[c][0] : ROT_IN_W'(raw_operand[c].re);
      value_im = mean_rotate ? mean_value[c][1] : ROT_IN_W'(raw_operand[c].im);
      cos_value = COS_TABLE[index];
      coef_sum = (COEF_W + 1)'(COS_TABLE[index]) + (COEF_W + 1)'(SIN_TABLE[index]);
      coef_diff = (COEF_W + 1)'(SIN_TABLE[index]) - (COEF_W + 1)'(COS_TABLE[index]);
      value_sum = (ROT_IN_W + 1)'(value_re) + (ROT_IN_W + 1)'(value_im);
      rotate_a[c][0] = ROT_A_W'(value_sum);
      rotate_b[c][0] = ROT_B_W'(cos_value);
      rotate_a[c][1] = ROT_A_W'(value_im);
      rotate_b[c][1] = ROT_B_W'(coef_sum);
      rotate_a[c][2] = ROT_A_W'(value_re);
      rotate_b[c][2] = ROT_B_W'(coef_diff);
      common = (ROT_W + 1)'(rotate_product[c][0]);
      rot_re[c] = ROT_W'(common - rotate_product[c][1]) + (1 <<< (ROT_FRAC - 1));
      rot_im[c] = ROT_W'(common + rotate_product[c][2]) + (1 <<< (ROT_FRAC - 1));
      landed[c][0] = V_W'(rot_re[c] >>> ROT_FRAC);
      landed[c][1] = V_W'(rot_im[c] >>> ROT_FRAC);
    end
  end

  // Window of five for row 0, one set of valid flags for all rows. Rows 1 and
  // up are summed in the cycle their newest entry lands from the rotators, so
  // their windows keep the four entries before it.
  vrow_t [TAPS-1:0] window_zero;
  vrow_t [NUM_STREAMS-2:0][TAPS-2:0] window_rotated;
  logic [TAPS-1:0] window_valid;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int j = 0; j < TAPS - 1; j++) window_zero[j] <= window_zero[j+1];
      for (int c = 0; c < NUM_CHAINS; c++) begin
        window_zero[TAPS-1][c][0] <= V_W'(in_data[0][c].re);
        window_zero[TAPS-1][c][1] <= V_W'(in_data[0][c].im);
      end
    end
    for (int s = 1; s < NUM_STREAMS; s++) begin
      if (land_raw && land_row == ROW_W'(s)) begin
        for (int j = 0; j < TAPS - 2; j++) window_rotated[s-1][j] <= window_rotated[s-1][j+1];
        window_rotated[s-1][TAPS-2] <= landed;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) window_valid <= '0;
    else if (in_valid) window_valid <= {in_present, in_restart ? (TAPS - 1)'(0) : window_valid[TAPS-1:1]};
  end

  // Weighted sum, 1 2 2 2 1 around the middle tap or 1 2 1 behind the newest
  logic [1:0] weight[TAPS];
  logic [3:0] weight_total;
  sum_value_t [NUM_CHAINS-1:0][1:0] sum;
  logic [3:0] sum_total;
  logic sum_valid;
  logic [ROW_W-1:0] sum_row;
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

  // Row s of a producing step is summed at L + s, as its raw row lands, and
  // takes the landing row as its newest tap
  vrow_t [TAPS-1:0] taps;

  always_comb begin
    taps = window_zero;
    for (int s = 1; s < NUM_STREAMS; s++) begin
      if (mean_row == ROW_W'(s)) begin
        for (int j = 0; j < TAPS - 1; j++) taps[j] = window_rotated[s-1][j];
        taps[TAPS-1] = landed;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mean_active) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        for (int part = 0; part < 2; part++) begin
          logic signed [SUM_W-1:0] term[TAPS];
          for (int j = 0; j < TAPS; j++) begin
            term[j] = '0;
            if (window_valid[j] && weight[j] == 2'd1) term[j] = SUM_W'(taps[j][c][part]);
            if (window_valid[j] && weight[j] == 2'd2) term[j] = SUM_W'(taps[j][c][part]) <<< 1;
          end
          sum[c][part] <= term[0] + term[1] + term[2] + term[3] + term[4];
        end
      end
      sum_total  <= weight_total;
      sum_row    <= mean_row;
      sum_centre <= mean_centre;
      sum_beat   <= mean_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) sum_valid <= 1'b0;
    else sum_valid <= mean_active;
  end

  // Mean by a reciprocal of the weight total, rounded half up. The
  // reciprocals for 3, 5 and 7 factor as 21845 = 5 x 17 x 257,
  // 13107 = 3 x 17 x 257 and 9362 = 2 (9 x 513 + 64), so three shared adds
  // form each of them.
  function automatic logic signed [SUM_W+RECIP_W:0] scale_by(input logic signed [SUM_W-1:0] value,
                                                             input logic [3:0] total);
    logic signed [SUM_W+RECIP_W:0] base;
    logic signed [SUM_W+RECIP_W:0] first;
    logic signed [SUM_W+RECIP_W:0] second;
    logic signed [SUM_W+RECIP_W:0] third;
    base = (SUM_W + RECIP_W + 1)'(value);
    case (total)
      4'd3: first = base + (base <<< 2);
      4'd5: first = base + (base <<< 1);
      default: first = base + (base <<< 3);
    endcase
    second = total == 4'd7 ? first + (first <<< 9) : first + (first <<< 4);
    third  = total == 4'd7 ? second + (base <<< 6) : second + (second <<< 8);
    case (total)
      4'd3, 4'd5: return third;
      4'd4: return base <<< 14;
      4'd7: return third <<< 1;
      4'd8: return base <<< 13;
      default: return '0;
    endcase
  endfunction

  operand_t scaled_row;
  crow_t [NUM_STREAMS-1:0] out_rows;

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [SUM_W+RECIP_W:0] scaled;
        scaled = scale_by(sum[c][part], sum_total) + (1 <<< (RECIP_W - 1));
        scaled_row[c][part] = ROT_IN_W'(scaled >>> RECIP_W);
      end
    end
  end

  // Row 0 needs no rotation and is clamped as it is scaled. The beat is
  // complete once row 0 is in and none of its rows waits for the rotators or
  // is still in them. The next beat's first mean row may be written in that
  // cycle.
  logic mean_write;
  logic zero_now;
  logic zero_done;
  logic beat_done;
  logic [NUM_STREAMS-1:0] pending_left;
  logic [NUM_STREAMS-1:0] pending_next;

  assign mean_write = sum_valid && sum_row != '0;
  assign zero_now = sum_valid && sum_row == '0;

  always_comb begin
    pending_left = pending;
    if (mean_rotate) pending_left[rotate_row] = 1'b0;
    pending_next = pending_left;
    if (mean_write) pending_next[sum_row] = 1'b1;
  end

  always_ff @(posedge clk) begin
    for (int s = 1; s < NUM_STREAMS; s++) begin
      if (mean_write && sum_row == ROW_W'(s)) begin
        mean_rows[s-1] <= scaled_row;
        mean_centres[s-1] <= sum_centre;
      end
    end
    if (zero_now) out_beat <= sum_beat;
  end

  assign beat_done = (zero_now || zero_done) && pending_left == '0 && !mean_rotate;

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      pending <= '0;
      zero_done <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      pending <= pending_next;
      out_valid <= beat_done;
      if (beat_done) zero_done <= 1'b0;
      else if (zero_now) zero_done <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (zero_now) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        out_rows[0][c].re <= clamp((ROT_W - ROT_FRAC)'(scaled_row[c][0]));
        out_rows[0][c].im <= clamp((ROT_W - ROT_FRAC)'(scaled_row[c][1]));
      end
    end
    for (int s = 1; s < NUM_STREAMS; s++) begin
      if (land_mean && land_row == ROW_W'(s)) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          out_rows[s][c].re <= clamp((ROT_W - ROT_FRAC)'(rot_re[c] >>> ROT_FRAC));
          out_rows[s][c].im <= clamp((ROT_W - ROT_FRAC)'(rot_im[c] >>> ROT_FRAC));
        end
      end
    end
  end

  // Streams of the build above N_ss carry zero
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      out_data[s] = STREAM_W'(s) <= nss_m1 ? out_rows[s] : '0;
    end
  end

endmodule
