// Sorted QR of every subcarrier on one shared datapath. The steps of
// successive subcarriers take turns on one 1/sqrt, one pivot scaler and the
// product lanes, each (step, operation) in a fixed phase of the 2 x N_ss
// frame given by dvr_mimo_prep_plan_pkg. Columns live in the store banks
// between steps, finished steps wait in the row store, and the rows of a
// subcarrier leave on N_ss consecutive cycles in QR order.
module dvr_mimo_prep_qr
  import dvr_pkg::*;
  import dvr_mimo_prep_pkg::*;
  import dvr_mimo_prep_plan_pkg::*;
#(
    parameter int NUM_CHAINS  = MAX_CHAINS,
    parameter int NUM_STREAMS = MAX_STREAMS
) (
    input  logic                     clk,
    input  logic                     rst_n,
           dvr_mimo_prep_link_if.dst in_link,
           dvr_mimo_prep_link_if.src out_link,
    output logic                     done
);

  typedef in_link.word_t word_t;

  localparam int NUM_ROWS = NUM_CHAINS + NUM_STREAMS;
  localparam int LANES = NUM_STREAMS > 2 ? 2 : 1;
  localparam int BANKS = NUM_STREAMS > 2 ? 2 : 1;
  localparam int DEPTH = 16 * NUM_STREAMS;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int ID_W = NUM_STREAMS > 1 ? $clog2(NUM_STREAMS) : 1;
  localparam int SEQ_W = 3;
  localparam int AGE_LEN = 24;
  localparam int PIVOT_DELAY = PLAN_RSQRT - PLAN_PIVOT_LEAD;
  localparam int LANE_W = ENTRY_W + MANT_W + 4;
  localparam int PROD_W = ENTRY_W + MANT_W + 1;

  typedef logic [STREAM_W-1:0] id_t;
  typedef entry_t [NUM_ROWS-1:0] column_t;
  typedef logic [NUM_STREAMS-1:0][NORM_W-1:0] norms_t;

  typedef struct packed {
    side_t                 side;
    logic [ADDR_W-1:0]     base;
    logic [SEQ_W-1:0]      seq;
    logic [STREAM_W-1:0]   step;
    id_t [NUM_STREAMS-1:0] order;
    norms_t                norms;
    id_t [NUM_STREAMS-1:0] rank;
    id_t                   pivot_pos;
    id_t                   pivot;
    logic [NORM_W-1:0]     norm;
  } job_t;

  typedef struct packed {
    side_t                    side;
    logic [ADDR_W-1:0]        base;
    logic [SEQ_W-1:0]         seq;
    logic [STREAM_W-1:0]      step;
    id_t                      pivot;
    logic [NORM_W-1:0]        norm;
    logic [MANT_W-1:0]        inv_mant;
    logic signed [EXPO_W-1:0] inv_exp;
  } info_t;

  // A column in flight through a lane, with the job it belongs to
  typedef struct packed {
    logic                valid;
    side_t               side;
    logic [ADDR_W-1:0]   base;
    logic [SEQ_W-1:0]    seq;
    logic [STREAM_W-1:0] step;
    id_t                 index;
    id_t                 id;
    logic                picked;
  } tag_t;

  typedef struct packed {
    id_t [NUM_STREAMS-1:0] order;
    norms_t                norms;
    side_t                 side;
    logic [ADDR_W-1:0]     base;
    logic [SEQ_W-1:0]      seq;
  } list_t;

  // Configuration of the pass, constant while a subcarrier is inside
  logic [STREAM_W-1:0] nss_m1;
  logic beamformed;
  logic [4:0] frame;

  assign frame = 5'(2 * (int'(nss_m1) + 1));

  // Input columns into the store and the list of step 0
  logic [ADDR_W-1:0] alloc_base;
  logic [ADDR_W-1:0] in_base;
  logic [ADDR_W-1:0] cur_base;
  logic [SEQ_W-1:0] in_seq;
  logic [SEQ_W-1:0] cur_seq;
  logic in_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // row fields and flags of a column word
  word_t in_word;
  /* verilator lint_on UNUSEDSIGNAL */
  list_t list[NUM_STREAMS];
  logic start_first;

  assign in_valid = in_link.valid;
  assign in_word = in_link.word;

  // A subcarrier's words must not run past the top of the stores, also when
  // the stream count has just grown, because the wrapped addresses would
  // meet the words of the next subcarrier
  assign in_base = !in_word.first ? cur_base :
      int'(alloc_base) + int'(in_word.side.nss_m1) + 1 > DEPTH ? '0 : alloc_base;
  assign in_seq = in_word.first ? cur_seq + 1'b1 : cur_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_base <= '0;
      cur_base <= '0;
      cur_seq <= '0;
      nss_m1 <= '0;
      beamformed <= 1'b0;
      start_first <= 1'b0;
    end else begin
      start_first <= in_valid && in_word.final_word;
      if (in_valid && in_word.first) begin
        cur_base <= in_base;
        cur_seq <= in_seq;
        nss_m1 <= in_word.side.nss_m1;
        beamformed <= in_word.side.beamformed;
        alloc_base <= in_base + ADDR_W'(in_word.side.nss_m1) + 1'b1;
      end
    end
  end

  // Step lists, filled by the input words (step 0) and the updated columns
  /* verilator lint_off UNUSEDSIGNAL */  // picked is for the lanes only
  tag_t norm_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NORM_W-1:0] norm_value;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      list[0].order[in_word.stream[ID_W-1:0]] <= in_word.stream;
      list[0].norms[in_word.stream[ID_W-1:0]] <= in_word.norm;
      list[0].side <= in_word.side;
      list[0].base <= in_base;
      list[0].seq <= in_seq;
    end
    for (int k = 1; k < NUM_STREAMS; k++) begin
      if (norm_tag.valid && int'(norm_tag.step) + 1 == k) begin
        list[k].order[norm_tag.index[ID_W-1:0]] <= norm_tag.id;
        list[k].norms[norm_tag.index[ID_W-1:0]] <= norm_value;
        list[k].side <= norm_tag.side;
        list[k].base <= norm_tag.base;
        list[k].seq <= norm_tag.seq;
      end
    end
  end

  // Step starts. Step 0 starts the cycle after its last input word, a later
  // step a fixed gap after the 1/sqrt of the step before it.
  logic [AGE_LEN-1:0] age[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] start;
  logic [5:0] gap;
  job_t held_job[NUM_STREAMS];

  assign gap = PLAN_GAP[beamformed][nss_m1];

  always_comb begin
    start = '0;
    start[0] = start_first;
    for (int k = 1; k < NUM_STREAMS; k++) begin
      start[k] = k <= int'(nss_m1) && age[k-1][gap-1];
    end
  end

  // The new job: in basic mode the first smallest norm of the list, in
  // beamformed mode the streams ranked by power at step 0
  job_t job_in;
  logic start_any;

  assign start_any = |start;

  always_comb begin
    list_t chosen;
    int count;
    int step;
    int rank;
    int best;
    job_in = '0;
    step   = 0;
    rank   = 0;
    best   = 0;
    for (int k = 0; k < NUM_STREAMS; k++) if (start[k]) step = k;
    chosen = list[step];
    count  = int'(nss_m1) + 1 - step;
    if (beamformed && step != 0) begin
      job_in = held_job[step-1];
      job_in.step = STREAM_W'(step);
      job_in.pivot = held_job[step-1].order[step];
      job_in.norm = held_job[step-1].norms[step];
    end else begin
      job_in.side  = chosen.side;
      job_in.base  = chosen.base;
      job_in.seq   = chosen.seq;
      job_in.step  = STREAM_W'(step);
      job_in.order = chosen.order;
      if (beamformed) begin
        // Rank by power, the first of equal norms ahead
        for (int i = 0; i < NUM_STREAMS; i++) begin
          rank = 0;
          for (int j = 0; j < NUM_STREAMS; j++) begin
            if (i < count && j < count && j != i &&
                (chosen.norms[j] > chosen.norms[i] || (j < i && chosen.norms[j] == chosen.norms[i])))
              rank++;
          end
          job_in.rank[i] = id_t'(rank);
        end
        for (int i = 0; i < NUM_STREAMS; i++) begin
          if (i < count) begin
            job_in.order[job_in.rank[i][ID_W-1:0]] = id_t'(i);
            job_in.norms[job_in.rank[i][ID_W-1:0]] = chosen.norms[i];
          end
        end
        job_in.pivot = job_in.order[0];
        job_in.norm  = job_in.norms[0];
      end else begin
        for (int i = 1; i < NUM_STREAMS; i++) begin
          if (i < count && chosen.norms[i] < chosen.norms[best]) best = i;
        end
        job_in.pivot_pos = id_t'(best);
        job_in.pivot = chosen.order[best];
        job_in.norm = chosen.norms[best];
      end
    end
  end

  // 1/sqrt of the pivot norm, shared by all steps
  logic inv_valid;
  logic [MANT_W-1:0] inv_mant_raw;
  logic signed [EXPO_W-1:0] inv_exp;
  logic inv_zero;
  job_t job_out;
  logic [MANT_W-1:0] inv_mant;

  dvr_rsqrt #(
      .IN_W(NORM_W),
      .IN_FRAC(NORM_FRAC),
      .MANT_W(MANT_W),
      .EXPONENT_W(EXPO_W),
      .USER_W($bits(job_t))
  ) u_rsqrt (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(start_any),
      .in_data(job_in.norm),
      .in_user(job_in),
      .out_valid(inv_valid),
      .out_mant(inv_mant_raw),
      .out_exp(inv_exp),
      .out_zero(inv_zero),
      .out_user(job_out)
  );

  assign inv_mant = inv_zero ? '0 : inv_mant_raw;

  // Age of the newest job of every step, counted from its 1/sqrt
  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (!rst_n) age[k] <= '0;
      else age[k] <= {age[k][AGE_LEN-2:0], inv_valid && int'(job_out.step) == k};
    end
  end

  always_ff @(posedge clk) begin
    if (inv_valid) held_job[job_out.step[ID_W-1:0]] <= job_out;
  end

  // Pivot read, PLAN_PIVOT_LEAD cycles ahead of the 1/sqrt
  logic [PIVOT_DELAY-1:0] pivot_pipe_valid;
  logic [ADDR_W-1:0] pivot_pipe_addr[PIVOT_DELAY];
  logic pivot_pipe_bank[PIVOT_DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) pivot_pipe_valid <= '0;
    else pivot_pipe_valid <= {pivot_pipe_valid[PIVOT_DELAY-2:0], start_any};
    pivot_pipe_addr[0] <= job_in.base + ADDR_W'(job_in.pivot);
    pivot_pipe_bank[0] <= PLAN_PIVOT_BANK[beamformed][nss_m1][job_in.step];
    for (int i = 1; i < PIVOT_DELAY; i++) begin
      pivot_pipe_addr[i] <= pivot_pipe_addr[i-1];
      pivot_pipe_bank[i] <= pivot_pipe_bank[i-1];
    end
  end

  // Projection reads of every step at their planned ages
  logic [BANKS-1:0] rd_en;
  logic [ADDR_W-1:0] rd_addr[BANKS];
  logic [BANKS-1:0] rd_pivot;
  tag_t rd_tag[BANKS];
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checker
  logic [NUM_STREAMS-1:0][NUM_STREAMS-1:0] proj_fire;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */  // the reads need only part of the job
    job_t job;
    /* verilator lint_on UNUSEDSIGNAL */
    id_t  id;
    int   count;
    int   bank;
    proj_fire = '0;
    job = '0;
    id = '0;
    for (int b = 0; b < BANKS; b++) begin
      rd_en[b] = 1'b0;
      rd_addr[b] = '0;
      rd_pivot[b] = 1'b0;
      rd_tag[b] = '0;
      if (pivot_pipe_valid[PIVOT_DELAY-1] && int'(pivot_pipe_bank[PIVOT_DELAY-1]) == b) begin
        rd_en[b] = 1'b1;
        rd_pivot[b] = 1'b1;
        rd_addr[b] = pivot_pipe_addr[PIVOT_DELAY-1];
      end
    end
    for (int k = 0; k < NUM_STREAMS; k++) begin
      count = beamformed ? int'(nss_m1) : int'(nss_m1) - k;
      bank  = int'(PLAN_BANK[beamformed][nss_m1][k]);
      job   = held_job[k];
      for (int j = 0; j < NUM_STREAMS - 1; j++) begin
        if (k <= int'(nss_m1) && j < count &&
            age[k][int'(PLAN_OFFSET[beamformed][nss_m1][j])]) begin
          // Basic mode mirrors the column swap of the reference QR, so the
          // first column takes the place the pivot leaves
          if (beamformed) id = j < int'(job.pivot) ? id_t'(j) : id_t'(j + 1);
          else if (j + 1 == int'(job.pivot_pos)) id = job.order[0];
          else id = job.order[j+1];
          proj_fire[k][j] = 1'b1;
          if (bank < BANKS) begin
            rd_en[bank] = 1'b1;
            rd_addr[bank] = job.base + ADDR_W'(id);
            rd_tag[bank].valid = 1'b1;
            rd_tag[bank].side = job.side;
            rd_tag[bank].base = job.base;
            rd_tag[bank].seq = job.seq;
            rd_tag[bank].step = STREAM_W'(k);
            rd_tag[bank].index = id_t'(j);
            rd_tag[bank].id = id;
            rd_tag[bank].picked = beamformed && int'(job.rank[id[ID_W-1:0]]) < k;
          end
        end
      end
    end
  end

  // Store banks. Writes come from the input, in basic mode from the updated
  // columns, and never from both in one cycle.
  logic [BANKS-1:0] wr_en;
  logic [ADDR_W-1:0] wr_addr[BANKS];
  column_t wr_data[BANKS];
  column_t rd_data[BANKS];
  logic upd_write;
  logic upd_bank;
  logic [ADDR_W-1:0] upd_addr;
  column_t upd_column;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      wr_en[b]   = 1'b0;
      wr_addr[b] = in_base + ADDR_W'(in_word.stream);
      wr_data[b] = in_word.body.column.entry;
      if (in_valid && (b == 0 || in_word.side.beamformed)) wr_en[b] = 1'b1;
      if (upd_write && int'(upd_bank) == b) begin
        wr_en[b]   = 1'b1;
        wr_addr[b] = upd_addr;
        wr_data[b] = upd_column;
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    dvr_ram_2p #(
        .WIDTH  ($bits(column_t)),
        .DEPTH  (DEPTH),
        .OUT_REG(1'b0)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .wr_en(wr_en[b]),
        .wr_addr(wr_addr[b]),
        .wr_data(wr_data[b]),
        .rd_en(rd_en[b]),
        .rd_addr(rd_addr[b]),
        .rd_data(rd_data[b])
    );
  end

  // Read data registered, the pivot for the scaler, columns for the lanes
  tag_t rd_tag_q[BANKS];
  logic [BANKS-1:0] rd_pivot_q;
  tag_t x0_tag[BANKS];
  column_t x0_column[BANKS];
  column_t pivot_column;

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (!rst_n) begin
        rd_tag_q[b].valid <= 1'b0;
        rd_pivot_q[b] <= 1'b0;
        x0_tag[b].valid <= 1'b0;
      end else begin
        rd_tag_q[b] <= rd_tag[b];
        rd_pivot_q[b] <= rd_pivot[b];
        x0_tag[b] <= rd_tag_q[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (rd_tag_q[b].valid) x0_column[b] <= rd_data[b];
      if (rd_pivot_q[b]) pivot_column <= rd_data[b];
    end
  end

  // Pivot scaling into q, which changes two cycles after the 1/sqrt
  info_t scale_in;
  info_t scale_out;
  logic scale_done;
  chan_t [NUM_ROWS-1:0] scale_q;
  logic signed [NUM_ROWS-1:0][CH_W:0] scale_sum;
  logic signed [NUM_ROWS-1:0][CH_W:0] scale_diff;
  chan_t [NUM_ROWS-1:0] q[NUM_STREAMS];
  logic signed [NUM_ROWS-1:0][CH_W:0] q_sum[NUM_STREAMS];
  logic signed [NUM_ROWS-1:0][CH_W:0] q_diff[NUM_STREAMS];
  info_t q_info[NUM_STREAMS];

  always_comb begin
    scale_in.side = job_out.side;
    scale_in.base = job_out.base;
    scale_in.seq = job_out.seq;
    scale_in.step = job_out.step;
    scale_in.pivot = job_out.pivot;
    scale_in.norm = job_out.norm;
    scale_in.inv_mant = inv_mant;
    scale_in.inv_exp = inv_exp;
  end

  dvr_mimo_prep_scale #(
      .NUM_ROWS(NUM_ROWS),
      .USER_W  ($bits(info_t))
  ) u_scale (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(inv_valid),
      .in_mant(inv_mant),
      .in_exp(inv_exp),
      .in_column(pivot_column),
      .in_user(scale_in),
      .out_valid(scale_done),
      .out_q(scale_q),
      .out_sum(scale_sum),
      .out_diff(scale_diff),
      .out_user(scale_out)
  );

  always_ff @(posedge clk) begin
    if (scale_done) begin
      q[scale_out.step[ID_W-1:0]] <= scale_q;
      q_sum[scale_out.step[ID_W-1:0]] <= scale_sum;
      q_diff[scale_out.step[ID_W-1:0]] <= scale_diff;
      q_info[scale_out.step[ID_W-1:0]] <= scale_out;
    end
  end

  // Lanes. Lane 0 projects the column of the bank that has one, lane 1
  // updates in basic mode and projects bank 1 in beamformed mode. With one
  // lane, the plan never gives it a projection and an update in one cycle.
  tag_t x2_tag[LANES];
  column_t x2_column;
  entry_t x2_r[LANES];
  logic [LANES-1:0] lane_update;
  column_t lane_operand[LANES];
  logic [STREAM_W-1:0] lane_step[LANES];
  logic signed [NUM_ROWS-1:0][LANE_W-1:0] lane_re[LANES];
  logic signed [NUM_ROWS-1:0][LANE_W-1:0] lane_im[LANES];
  tag_t x1_tag[LANES];
  column_t x1_column;
  logic upd_start;

  assign upd_start = x2_tag[0].valid && !beamformed;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_update[l] = 1'b0;
      lane_operand[l] = '0;
      lane_step[l] = '0;
    end
    if (LANES == 1 || !beamformed) begin
      for (int b = 0; b < BANKS; b++) begin
        if (x0_tag[b].valid) begin
          lane_operand[0] = x0_column[b];
          lane_step[0] = x0_tag[b].step;
        end
      end
    end else begin
      lane_operand[0] = x0_column[0];
      lane_step[0] = x0_tag[0].step;
    end
    if (LANES == 2 && beamformed) begin
      lane_operand[LANES-1] = x0_column[BANKS-1];
      lane_step[LANES-1] = x0_tag[BANKS-1].step;
    end
    if (upd_start) begin
      lane_update[LANES-1] = 1'b1;
      for (int k = 0; k < NUM_ROWS; k++) lane_operand[LANES-1][k] = x2_r[0];
      lane_step[LANES-1] = x2_tag[0].step;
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
        .q(q[lane_step[l][ID_W-1:0]]),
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
        if (x0_tag[b].valid && (LANES == 1 || !beamformed || b == 0)) x1_tag[0] <= x0_tag[b];
      end
      if (LANES == 2) x1_tag[LANES-1] <= beamformed ? x0_tag[BANKS-1] : none;
    end
  end

  always_ff @(posedge clk) begin
    x1_column <= lane_operand[0];
  end

  // X2, r = q^H a
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) x2_tag[l].valid <= 1'b0;
    end else begin
      for (int l = 0; l < LANES; l++) x2_tag[l] <= x1_tag[l];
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
      x2_r[l].re <= ENTRY_W'(saturate(shift_round(sum_re, CH_W - 1), ENTRY_W));
      x2_r[l].im <= ENTRY_W'(saturate(shift_round(sum_im, CH_W - 1), ENTRY_W));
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x3_tag.valid   <= 1'b0;
      x4_tag.valid   <= 1'b0;
      x5_tag.valid   <= 1'b0;
      norm_tag.valid <= 1'b0;
    end else begin
      x3_tag   <= upd_start ? x2_tag[0] : '0;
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

  assign upd_write  = x4_tag.valid;
  assign upd_bank   = PLAN_BANK[beamformed][nss_m1][x4_tag.step+1'b1];
  assign upd_addr   = x4_tag.base + ADDR_W'(x4_tag.id);
  assign upd_column = x4_column;

  always_ff @(posedge clk) begin
    logic [NORM_W-1:0] total;
    for (int k = 0; k < NUM_ROWS; k++) begin
      x5_square[k] <= NORM_W'(square_of(x4_column[k].re)) + NORM_W'(square_of(x4_column[k].im));
    end
    total = '0;
    for (int k = 0; k < NUM_ROWS; k++) total += x5_square[k];
    norm_value <= total;
  end

  // Row words. A step's row takes q and the pivot at age 3, collects r
  // until the end of its frame and is written to the row store at age
  // frame + 3, which is also when the next job of the step takes it over.
  word_t row_word[NUM_STREAMS];
  logic [ADDR_W-1:0] row_base[NUM_STREAMS];
  logic row_write;
  logic [ADDR_W-1:0] row_wr_addr;
  word_t row_wr_data;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (age[s][2]) begin
        row_word[s] <= '0;
        row_word[s].side <= q_info[s].side;
        row_word[s].is_row <= 1'b1;
        row_word[s].stream <= q_info[s].pivot;
        row_word[s].qr_index <= STREAM_W'(s);
        row_word[s].norm <= q_info[s].norm;
        row_word[s].body.row.inv_mant <= q_info[s].inv_mant;
        row_word[s].body.row.inv_exp <= q_info[s].inv_exp;
        for (int c = 0; c < NUM_CHAINS; c++) row_word[s].body.row.q_top[c] <= q[s][c];
        row_base[s] <= q_info[s].base;
      end else begin
        for (int l = 0; l < LANES; l++) begin
          if (x2_tag[l].valid && int'(x2_tag[l].step) == s) begin
            entry_t r;
            r = x2_r[l];
            if (!beamformed || x2_tag[l].picked) begin
              row_word[s].body.row.cancel[x2_tag[l].id[ID_W-1:0]] <= r;
              row_word[s].body.row.cancel_valid[x2_tag[l].id[ID_W-1:0]] <= 1'b1;
            end else begin
              row_word[s].body.row.resid <= row_word[s].body.row.resid + NORM_W'(square_of(r.re)) +
                  NORM_W'(square_of(r.im));
            end
          end
        end
      end
    end
  end

  always_comb begin
    row_write   = 1'b0;
    row_wr_addr = '0;
    row_wr_data = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (s <= int'(nss_m1) && age[s][frame+5'd2]) begin
        row_write   = 1'b1;
        row_wr_addr = row_base[s] + ADDR_W'(s);
        row_wr_data = row_word[s];
      end
    end
  end

  // Row reads, one per cycle in QR order from the cycle after the last step
  // is written. The base is taken as the last row goes in, before the next
  // job of that step takes the row register.
  logic row_busy;
  logic [STREAM_W-1:0] row_pos;
  logic [ADDR_W-1:0] row_rd_base;
  logic row_rd_en;
  word_t row_rd_data;
  logic row_rd_q;

  assign row_rd_en = row_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_busy <= 1'b0;
      row_pos  <= '0;
    end else if (age[nss_m1[ID_W-1:0]][frame+5'd2]) begin
      row_busy <= 1'b1;
      row_pos <= '0;
      row_rd_base <= row_base[nss_m1[ID_W-1:0]];
    end else if (row_busy) begin
      row_pos <= row_pos + 1'b1;
      if (row_pos == nss_m1) row_busy <= 1'b0;
    end
  end

  assign done = row_busy && row_pos == nss_m1;

  dvr_ram_2p #(
      .WIDTH  ($bits(word_t)),
      .DEPTH  (DEPTH),
      .OUT_REG(1'b0)
  ) u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(row_write),
      .wr_addr(row_wr_addr),
      .wr_data(row_wr_data),
      .rd_en(row_rd_en),
      .rd_addr(row_rd_base + ADDR_W'(row_pos)),
      .rd_data(row_rd_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_rd_q <= 1'b0;
      out_link.valid <= 1'b0;
    end else begin
      row_rd_q <= row_rd_en;
      out_link.valid <= row_rd_q;
    end
  end

  always_ff @(posedge clk) begin
    if (row_rd_q) out_link.word <= row_rd_data;
  end

  // Packed views for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_STREAMS-1:0][SEQ_W-1:0] chk_q_seq;
  logic [NUM_STREAMS-1:0][AGE_LEN-1:0] chk_age;
  logic [BANKS-1:0][ADDR_W-1:0] chk_rd_addr;
  logic [BANKS-1:0] chk_x0_valid;
  logic [BANKS-1:0][STREAM_W-1:0] chk_x0_step;
  logic [BANKS-1:0][SEQ_W-1:0] chk_x0_seq;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      chk_q_seq[k] = q_info[k].seq;
      chk_age[k]   = age[k];
    end
    for (int b = 0; b < BANKS; b++) begin
      chk_rd_addr[b]  = rd_addr[b];
      chk_x0_valid[b] = x0_tag[b].valid;
      chk_x0_step[b]  = x0_tag[b].step;
      chk_x0_seq[b]   = x0_tag[b].seq;
    end
  end

endmodule
