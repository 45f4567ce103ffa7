// Products of the prep QR. The pivot scaler turns a pivot column into q of
// its step, the lanes project the other columns on it (r = q^H a), and in
// basic mode the update path subtracts r q, writes the updated column back
// to the store and sends its new norm to the list of the next step.
module dvr_mimo_prep_qr_lanes
  import dvr_pkg::*;
  import dvr_mimo_prep_pkg::*;
  import dvr_mimo_prep_plan_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
          dvr_mimo_prep_qr_if.lanes qr
);

  localparam int NUM_STREAMS = qr.NUM_STREAMS;
  localparam int NUM_ROWS = qr.NUM_ROWS;
  localparam int LANES = qr.LANES;
  localparam int BANKS = qr.BANKS;
  localparam int ADDR_W = qr.ADDR_W;
  localparam int ID_W = qr.ID_W;
  localparam int LANE_W = ENTRY_W + MANT_W + 4;
  localparam int PROD_W = ENTRY_W + MANT_W + 1;

  typedef qr.tag_t tag_t;
  typedef qr.info_t info_t;
  typedef qr.column_t column_t;



  // Pivot scaling into q, which changes two cycles after the 1/sqrt
  info_t scale_out;
  logic scale_done;
  chan_t [NUM_ROWS-1:0] scale_q;
  logic signed [NUM_ROWS-1:0][CH_W:0] scale_sum;
  logic signed [NUM_ROWS-1:0][CH_W:0] scale_diff;
  logic signed [NUM_ROWS-1:0][CH_W:0] q_sum[NUM_STREAMS];
  logic signed [NUM_ROWS-1:0][CH_W:0] q_diff[NUM_STREAMS];

  dvr_mimo_prep_scale #(
      .NUM_ROWS(NUM_ROWS),
      .USER_W  ($bits(info_t))
  ) u_scale (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(qr.inv_valid),
      .in_mant(qr.inv_info.inv_mant),
      .in_exp(qr.inv_info.inv_exp),
      .in_column(qr.pivot_column),
      .in_user(qr.inv_info),
      .out_valid(scale_done),
      .out_q(scale_q),
      .out_sum(scale_sum),
      .out_diff(scale_diff),
      .out_user(scale_out)
  );

  always_ff @(posedge clk) begin
    if (scale_done) begin
      qr.q[scale_out.step[ID_W-1:0]] <= scale_q;
      q_sum[scale_out.step[ID_W-1:0]] <= scale_sum;
      q_diff[scale_out.step[ID_W-1:0]] <= scale_diff;
      qr.q_info[scale_out.step[ID_W-1:0]] <= scale_out;
    end
  end

  // Lanes. Lane 0 projects the column of the bank that has one, lane 1
  // updates in basic mode and projects bank 1 in beamformed mode. With one
  // lane, the plan never gives it a projection and an update in one cycle.
  column_t x2_column;
  logic [LANES-1:0] lane_update;
  column_t lane_operand[LANES];
  logic [STREAM_W-1:0] lane_step[LANES];
  logic signed [NUM_ROWS-1:0][LANE_W-1:0] lane_re[LANES];
  logic signed [NUM_ROWS-1:0][LANE_W-1:0] lane_im[LANES];
  tag_t x1_tag[LANES];
  column_t x1_column;
  logic upd_start;

  assign upd_start = qr.x2_tag[0].valid && !qr.beamformed;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_update[l] = 1'b0;
      lane_operand[l] = '0;
      lane_step[l] = '0;
    end
    if (LANES == 1 || !qr.beamformed) begin
      for (int b = 0; b < BANKS; b++) begin
        if (qr.x0_tag[b].valid) begin
          lane_operand[0] = qr.x0_column[b];
          lane_step[0] = qr.x0_tag[b].step;
        end
      end
    end else begin
      lane_operand[0] = qr.x0_column[0];
      lane_step[0] = qr.x0_tag[0].step;
    end
    if (LANES == 2 && qr.beamformed) begin
      lane_operand[LANES-1] = qr.x0_column[BANKS-1];
      lane_step[LANES-1] = qr.x0_tag[BANKS-1].step;
    end
    if (upd_start) begin
      lane_update[LANES-1] = 1'b1;
      for (int k = 0; k < NUM_ROWS; k++) lane_operand[LANES-1][k] = qr.x2_r[0];
      lane_step[LANES-1] = qr.x2_tag[0].step;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    dvr_mimo_prep_lane #(
        .NUM_ROWS(NUM_ROWS),
        .OUT_W   (LANE_W)
    ) u_lane (
        .clk(clk),
        .update(lane_update[l]),
        .operand(lane_operand[l]),
        .q(qr.q[lane_step[l][ID_W-1:0]]),
        .q_sum(q_sum[lane_step[l][ID_W-1:0]]),
        .q_diff(q_diff[lane_step[l][ID_W-1:0]]),
        .out_re(lane_re[l]),
        .out_im(lane_im[l])
    );
  end

  // X1, products registered in the lanes
  always_ff @(posedge clk) begin
    tag_t none;
    none = '0;
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) x1_tag[l] <= none;
    end else begin
      x1_tag[0] <= none;
      for (int b = 0; b < BANKS; b++) begin
        if (qr.x0_tag[b].valid && (LANES == 1 || !qr.beamformed || b == 0))
          x1_tag[0] <= qr.x0_tag[b];
      end
      if (LANES == 2) x1_tag[LANES-1] <= qr.beamformed ? qr.x0_tag[BANKS-1] : none;
    end
  end

  always_ff @(posedge clk) begin
    x1_column <= lane_operand[0];
  end

  // X2, r = q^H a
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) qr.x2_tag[l].valid <= 1'b0;
    end else begin
      for (int l = 0; l < LANES; l++) qr.x2_tag[l] <= x1_tag[l];
    end
  end

  always_ff @(posedge clk) begin
    x2_column <= x1_column;
    for (int l = 0; l < LANES; l++) begin
      logic signed [63:0] sum_re;
      logic signed [63:0] sum_im;
      sum_re = '0;
      sum_im = '0;
      for (int k = 0; k < NUM_ROWS; k++) begin
        sum_re += 64'($signed(lane_re[l][k]));
        sum_im += 64'($signed(lane_im[l][k]));
      end
      qr.x2_r[l].re <= ENTRY_W'(saturate(shift_round(sum_re, CH_W - 1), ENTRY_W));
      qr.x2_r[l].im <= ENTRY_W'(saturate(shift_round(sum_im, CH_W - 1), ENTRY_W));
    end
  end

  // X3 to X6, basic-mode update: r q products, the updated column written
  // back for the next step, its squares and its new norm
  tag_t x3_tag;
  column_t x3_column;
  tag_t x4_tag;
  column_t x4_column;
  tag_t x5_tag;
  logic [NORM_W-1:0] x5_square[NUM_ROWS];
  tag_t norm_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x3_tag.valid   <= 1'b0;
      x4_tag.valid   <= 1'b0;
      x5_tag.valid   <= 1'b0;
      norm_tag.valid <= 1'b0;
    end else begin
      x3_tag   <= upd_start ? qr.x2_tag[0] : '0;
      x4_tag   <= x3_tag;
      x5_tag   <= x4_tag;
      norm_tag <= x5_tag;
    end
  end

  always_ff @(posedge clk) begin
    x3_column <= x2_column;
    for (int k = 0; k < NUM_ROWS; k++) begin
      logic signed [PROD_W-1:0] upd_re;
      logic signed [PROD_W-1:0] upd_im;
      entry_t entry;
      entry  = x3_column[k];
      upd_re = PROD_W'(lane_re[LANES-1][k]);
      upd_im = PROD_W'(lane_im[LANES-1][k]);
      x4_column[k].re <= ENTRY_W'(saturate(
          64'(entry.re) - shift_round(64'(upd_re), CH_W - 1), ENTRY_W
      ));
      x4_column[k].im <= ENTRY_W'(saturate(
          64'(entry.im) - shift_round(64'(upd_im), CH_W - 1), ENTRY_W
      ));
    end
  end

  assign qr.upd_write  = x4_tag.valid;
  assign qr.upd_bank   = PLAN_BANK[qr.beamformed][qr.nss_m1][x4_tag.step+1'b1];
  assign qr.upd_addr   = x4_tag.base + ADDR_W'(x4_tag.id);
  assign qr.upd_column = x4_column;

  always_ff @(posedge clk) begin
    logic [NORM_W-1:0] total;
    for (int k = 0; k < NUM_ROWS; k++) begin
      x5_square[k] <= NORM_W'(square_of(x4_column[k].re)) + NORM_W'(square_of(x4_column[k].im));
    end
    total = '0;
    for (int k = 0; k < NUM_ROWS; k++) total += x5_square[k];
    qr.norm_value <= total;
  end

  // To the step lists
  assign qr.norm_tag = norm_tag;

endmodule
