// Step control of the prep QR. A step starts from its list of columns and
// norms, picks its pivot and takes its turn on the shared 1/sqrt. From then
// on its age times the pivot read and the projection reads of the column
// store on the fixed plan.
module dvr_mimo_prep_qr_step
  import dvr_pkg::*;
  import dvr_mimo_prep_pkg::*;
  import dvr_mimo_prep_plan_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
          dvr_mimo_prep_link_if.dst in_link,
          dvr_mimo_prep_qr_if.step  qr
);

  localparam int NUM_STREAMS = qr.NUM_STREAMS;
  localparam int BANKS = qr.BANKS;
  localparam int ADDR_W = qr.ADDR_W;
  localparam int ID_W = qr.ID_W;
  localparam int SEQ_W = qr.SEQ_W;
  localparam int AGE_LEN = qr.AGE_LEN;
  localparam int PIVOT_DELAY = PLAN_RSQRT - PLAN_PIVOT_LEAD;

  typedef in_link.word_t word_t;
  typedef qr.id_t id_t;
  typedef qr.tag_t tag_t;
  typedef qr.info_t info_t;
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
    id_t [NUM_STREAMS-1:0] order;
    norms_t                norms;
    side_t                 side;
    logic [ADDR_W-1:0]     base;
    logic [SEQ_W-1:0]      seq;
  } list_t;

  logic  in_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // column entries and flags of a column word
  word_t in_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_valid = in_link.valid;
  assign in_word  = in_link.word;

  // Step lists, filled by the input words (step 0) and the updated columns
  list_t list[NUM_STREAMS];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      list[0].order[in_word.stream[ID_W-1:0]] <= in_word.stream;
      list[0].norms[in_word.stream[ID_W-1:0]] <= in_word.norm;
      list[0].side <= in_word.side;
      list[0].base <= qr.in_base;
      list[0].seq <= qr.in_seq;
    end
    for (int k = 1; k < NUM_STREAMS; k++) begin
      if (qr.norm_tag.valid && int'(qr.norm_tag.step) + 1 == k) begin
        list[k].order[qr.norm_tag.index[ID_W-1:0]] <= qr.norm_tag.id;
        list[k].norms[qr.norm_tag.index[ID_W-1:0]] <= qr.norm_value;
        list[k].side <= qr.norm_tag.side;
        list[k].base <= qr.norm_tag.base;
        list[k].seq <= qr.norm_tag.seq;
      end
    end
  end

  // Step starts. Step 0 starts the cycle after its last input word, a later
  // step a fixed gap after the 1/sqrt of the step before it.
  logic [AGE_LEN-1:0] age[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] start;
  logic [5:0] gap;
  job_t held_job[NUM_STREAMS];

  assign gap = PLAN_GAP[qr.beamformed][qr.nss_m1];

  always_comb begin
    start = '0;
    start[0] = qr.start_first;
    for (int k = 1; k < NUM_STREAMS; k++) begin
      start[k] = k <= int'(qr.nss_m1) && age[k-1][gap-1];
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
    count  = int'(qr.nss_m1) + 1 - step;
    if (qr.beamformed && step != 0) begin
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
      if (qr.beamformed) begin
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
    pivot_pipe_bank[0] <= PLAN_PIVOT_BANK[qr.beamformed][qr.nss_m1][job_in.step];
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
      count = qr.beamformed ? int'(qr.nss_m1) : int'(qr.nss_m1) - k;
      bank  = int'(PLAN_BANK[qr.beamformed][qr.nss_m1][k]);
      job   = held_job[k];
      for (int j = 0; j < NUM_STREAMS - 1; j++) begin
        if (k <= int'(qr.nss_m1) && j < count &&
            age[k][int'(PLAN_OFFSET[qr.beamformed][qr.nss_m1][j])]) begin
          // Basic mode mirrors the column swap of the reference QR, so the
          // first column takes the place the pivot leaves
          if (qr.beamformed) id = j < int'(job.pivot) ? id_t'(j) : id_t'(j + 1);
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
            rd_tag[bank].picked = qr.beamformed && int'(job.rank[id[ID_W-1:0]]) < k;
          end
        end
      end
    end
  end

  // To the store and the pivot scaler
  info_t inv_info;

  always_comb begin
    inv_info.side = job_out.side;
    inv_info.base = job_out.base;
    inv_info.seq = job_out.seq;
    inv_info.step = job_out.step;
    inv_info.pivot = job_out.pivot;
    inv_info.norm = job_out.norm;
    inv_info.inv_mant = inv_mant;
    inv_info.inv_exp = inv_exp;
  end

  assign qr.age = age;
  assign qr.inv_valid = inv_valid;
  assign qr.inv_info = inv_info;
  assign qr.rd_en = rd_en;
  assign qr.rd_addr = rd_addr;
  assign qr.rd_pivot = rd_pivot;
  assign qr.rd_tag = rd_tag;

endmodule
