// One step of the sorted QR, or of the beamformed ordering, for a stream of
// subcarriers. The words of a subcarrier are written to a slot memory while
// we pick the pivot column. Once 1/sqrt of its norm is known we read the
// pivot back, scale it into q and then read the other words one per cycle.
// Each column is projected on the pivot and, in basic mode, has the
// projection removed. The finished step leaves as a row word behind the
// forwarded words.
module dvr_mimo_prep_step
  import dvr_pkg::*;
  import dvr_mimo_prep_pkg::*;
#(
    parameter int NUM_CHAINS  = MAX_CHAINS,
    parameter int NUM_STREAMS = MAX_STREAMS,
    parameter int STEP        = 0
) (
    input logic                     clk,
    input logic                     rst_n,
          dvr_mimo_prep_link_if.dst in_link,
          dvr_mimo_prep_link_if.src out_link
);

  typedef in_link.word_t word_t;

  logic  in_valid;
  word_t in_word;

  assign in_valid = in_link.valid;
  assign in_word  = in_link.word;

  localparam int NUM_ROWS = NUM_CHAINS + NUM_STREAMS;
  localparam int HALF = (NUM_ROWS + 1) / 2;
  localparam int WORDS_PER_SLOT = 2 * NUM_STREAMS;
  localparam int WORD_IDX_W = $clog2(WORDS_PER_SLOT);
  localparam int WORD_COUNT_W = WORD_IDX_W + 1;
  localparam int STREAM_IDX_W = NUM_STREAMS > 1 ? $clog2(NUM_STREAMS) : 1;
  // The last step never has a column left to update
  localparam bit HAS_UPDATE = STEP < NUM_STREAMS - 1;
  localparam int ADDR_W = SLOT_W + WORD_IDX_W;
  localparam int DEPTH = SLOTS * WORDS_PER_SLOT;
  localparam int LAST = 6;
  localparam int PROD_W = ENTRY_W + MANT_W + 1;
  localparam int DOT_W = ENTRY_W + MANT_W + 1;

  typedef struct packed {
    side_t                   side;
    logic                    active;
    logic [SLOT_W-1:0]       slot;
    logic [WORD_IDX_W-1:0]   pivot;
    logic [WORD_COUNT_W-1:0] words;
    logic [STREAM_W-1:0]     stream;
    logic [NORM_W-1:0]       norm;
  } job_t;

  typedef struct packed {
    logic valid;
    logic token;
    logic dot;
    logic update;
  } ctx_t;

  typedef logic signed [PROD_W-1:0] prod_t;

  // Write side and pivot search
  logic [SLOT_W-1:0] wr_slot;
  logic [WORD_IDX_W-1:0] wr_next;
  logic [SLOT_W-1:0] cur_slot;
  logic [WORD_IDX_W-1:0] cur_index;
  logic cand_found;
  logic [WORD_IDX_W-1:0] cand_index;
  logic [NORM_W-1:0] cand_norm;
  logic [STREAM_W-1:0] cand_stream;
  logic eligible;
  logic take;
  logic win_found;
  job_t job_in;

  assign cur_slot  = in_word.first ? wr_slot + 1'b1 : wr_slot;
  assign cur_index = in_word.first ? '0 : wr_next;
  assign eligible  = !in_word.is_row && !(in_word.side.beamformed && in_word.picked);

  always_comb begin
    take = 1'b0;
    if (eligible) begin
      if (in_word.first || !cand_found) take = 1'b1;
      else if (in_word.side.beamformed) take = in_word.norm > cand_norm;
      else take = in_word.norm < cand_norm;
    end
  end

  assign win_found = take || (cand_found && !in_word.first);

  always_comb begin
    job_in.side   = in_word.side;
    job_in.active = win_found && (STEP <= int'(in_word.side.nss_m1));
    job_in.slot   = cur_slot;
    job_in.words  = WORD_COUNT_W'(cur_index) + 1'b1;
    job_in.pivot  = take ? cur_index : cand_index;
    job_in.stream = take ? in_word.stream : cand_stream;
    job_in.norm   = take ? in_word.norm : cand_norm;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_slot <= '0;
      wr_next <= '0;
      cand_found <= 1'b0;
    end else if (in_valid) begin
      wr_slot <= cur_slot;
      wr_next <= cur_index + 1'b1;
      cand_found <= win_found;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && take) begin
      cand_index  <= cur_index;
      cand_norm   <= in_word.norm;
      cand_stream <= in_word.stream;
    end
  end

  // 1/sqrt of the pivot norm
  logic inv_valid;
  logic [MANT_W-1:0] inv_mant;
  logic signed [EXPO_W-1:0] inv_exp;
  logic inv_zero;
  job_t job_out;

  dvr_rsqrt #(
      .IN_W(NORM_W),
      .IN_FRAC(NORM_FRAC),
      .MANT_W(MANT_W),
      .EXPONENT_W(EXPO_W),
      .USER_W($bits(job_t))
  ) u_rsqrt (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid && in_word.final_word),
      .in_data(job_in.norm),
      .in_user(job_in),
      .out_valid(inv_valid),
      .out_mant(inv_mant),
      .out_exp(inv_exp),
      .out_zero(inv_zero),
      .out_user(job_out)
  );

  // Pivot column scaled to unit norm, half a column per cycle. A job starts
  // one cycle after its 1/sqrt, when its pivot column comes back from the
  // slot store. We multiply the first half straight from the read data and park
  // the second half for the next cycle. Jobs beyond nss_m1 leave q alone.
  //
  // q changes in one cycle, two cycles after the job starts. By then the
  // previous job has read its last word, so its products and its row word
  // (which takes q at X1) still see the old q, while the first word of the
  // new job reaches X1 just as the new q is in place.
  typedef struct packed {
    side_t                 side;
    logic                  active;
    logic [SLOT_W-1:0]     slot;
    logic [WORD_IDX_W-1:0] pivot;
    logic [STREAM_W-1:0]   stream;
    logic [NORM_W-1:0]     norm;
  } held_t;

  typedef struct packed {
    chan_t                value;
    logic signed [CH_W:0] sum;
    logic signed [CH_W:0] diff;
  } q_entry_t;

  job_t pend;
  logic [MANT_W-1:0] pend_inv_mant;
  logic signed [EXPO_W-1:0] pend_inv_exp;
  held_t job;
  logic [MANT_W-1:0] job_inv_mant;
  logic signed [EXPO_W-1:0] job_inv_exp;
  logic pivot_valid;
  word_t rd_data;
  logic scale_start;
  logic scale_second;
  logic scale_done;
  entry_t [HALF-1:0] pivot_rest;
  logic [MANT_W-1:0] scale_mant;
  logic signed [EXPO_W-1:0] scale_exp;
  prod_t [HALF-1:0] scale_prod_re;
  prod_t [HALF-1:0] scale_prod_im;
  q_entry_t [HALF-1:0] scale_round;
  q_entry_t [HALF-1:0] q_first_half;
  chan_t [NUM_ROWS-1:0] q;
  logic signed [CH_W:0] q_sum[NUM_ROWS];
  logic signed [CH_W:0] q_diff[NUM_ROWS];

  assign scale_start = pivot_valid && pend.active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pivot_valid  <= 1'b0;
      scale_second <= 1'b0;
      scale_done   <= 1'b0;
    end else begin
      pivot_valid  <= inv_valid;
      scale_second <= scale_start;
      scale_done   <= scale_second;
    end
  end

  always_ff @(posedge clk) begin
    if (inv_valid) begin
      pend <= job_out;
      pend_inv_mant <= inv_zero ? '0 : inv_mant;
      pend_inv_exp <= inv_exp;
    end
  end

  always_ff @(posedge clk) begin
    if (pivot_valid) begin
      job.side <= pend.side;
      job.active <= pend.active;
      job.slot <= pend.slot;
      job.pivot <= pend.pivot;
      job.stream <= pend.stream;
      job.norm <= pend.norm;
      job_inv_mant <= pend_inv_mant;
      job_inv_exp <= pend_inv_exp;
    end
  end

  // One set of multipliers, first on the read data, then on the parked half
  always_ff @(posedge clk) begin
    if (scale_start) begin
      scale_mant <= pend_inv_mant;
      scale_exp  <= pend_inv_exp;
      for (int k = 0; k < HALF; k++) begin
        pivot_rest[k] <= HALF + k < NUM_ROWS ? rd_data.body.column.entry[HALF+k] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scale_start || scale_second) begin
      for (int k = 0; k < HALF; k++) begin
        entry_t entry;
        logic [MANT_W-1:0] mant;
        entry = scale_start ? rd_data.body.column.entry[k] : pivot_rest[k];
        mant  = scale_start ? pend_inv_mant : scale_mant;
        scale_prod_re[k] <= entry.re * $signed({1'b0, mant});
        scale_prod_im[k] <= entry.im * $signed({1'b0, mant});
      end
    end
  end

  // The sum and difference of the parts of q let the complex products with q
  // take three real multiplies instead of four
  always_comb begin
    for (int k = 0; k < HALF; k++) begin
      logic signed [CH_W-1:0] q_re;
      logic signed [CH_W-1:0] q_im;
      q_re =
          CH_W'(saturate(shift_round(64'(scale_prod_re[k]), ENTRY_FRAC - int'(scale_exp)), CH_W));
      q_im =
          CH_W'(saturate(shift_round(64'(scale_prod_im[k]), ENTRY_FRAC - int'(scale_exp)), CH_W));
      scale_round[k].value.re = q_re;
      scale_round[k].value.im = q_im;
      scale_round[k].sum = (CH_W + 1)'(q_re) + (CH_W + 1)'(q_im);
      scale_round[k].diff = (CH_W + 1)'(q_re) - (CH_W + 1)'(q_im);
    end
  end

  always_ff @(posedge clk) begin
    if (scale_second) q_first_half <= scale_round;
  end

  always_ff @(posedge clk) begin
    if (scale_done) begin
      for (int k = 0; k < HALF; k++) begin
        q[k] <= q_first_half[k].value;
        q_sum[k] <= q_first_half[k].sum;
        q_diff[k] <= q_first_half[k].diff;
        if (HALF + k < NUM_ROWS) begin
          q[HALF+k] <= scale_round[k].value;
          q_sum[HALF+k] <= scale_round[k].sum;
          q_diff[HALF+k] <= scale_round[k].diff;
        end
      end
    end
  end

  // Read sequence: the other words, then the row token
  logic seq_busy;
  logic [WORD_COUNT_W-1:0] seq_pos;
  logic [WORD_COUNT_W-1:0] seq_end;
  logic seq_basic;
  logic seq_skip_pivot;
  logic seq_first;
  logic [WORD_IDX_W-1:0] seq_word;
  logic seq_token;
  logic seq_is_pivot;
  logic pivot_read;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;

  // A stage beyond nss_m1 has no use for q. Its jobs can come as close as
  // their reads, so they must not read a pivot.
  assign pivot_read = inv_valid && job_out.active;

  // Basic mode mirrors the column swap of the reference QR, so the first
  // column takes the place the pivot leaves.
  always_comb begin
    seq_token = seq_pos == seq_end;
    seq_word  = seq_pos[WORD_IDX_W-1:0];
    if (seq_basic && !seq_token && seq_word == job.pivot) seq_word = '0;
    seq_is_pivot = job.active && seq_word == job.pivot;
    rd_en = pivot_read || (seq_busy && !seq_token);
    rd_addr = pivot_read ? {job_out.slot, job_out.pivot} : {job.slot, seq_word};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_busy <= 1'b0;
      seq_pos <= '0;
      seq_end <= '0;
      seq_basic <= 1'b0;
      seq_skip_pivot <= 1'b0;
      seq_first <= 1'b0;
    end else if (pivot_valid) begin
      seq_busy <= 1'b1;
      seq_basic <= pend.active && !pend.side.beamformed;
      seq_skip_pivot <= pend.active && pend.side.beamformed && STEP == int'(pend.side.nss_m1);
      seq_pos <= ((pend.active && !pend.side.beamformed) ||
                  (pend.active && STEP == int'(pend.side.nss_m1) && pend.pivot == '0)) ?
          WORD_COUNT_W'(1) : '0;
      seq_end <= pend.words;
      seq_first <= 1'b1;
    end else if (seq_busy) begin
      seq_first <= 1'b0;
      seq_pos   <= seq_pos + 1'b1;
      if (seq_token) seq_busy <= 1'b0;
      else if (seq_skip_pivot && seq_pos + 1'b1 == WORD_COUNT_W'(job.pivot))
        seq_pos <= seq_pos + WORD_COUNT_W'(2);
    end
  end

  dvr_ram_2p #(
      .WIDTH  ($bits(word_t)),
      .DEPTH  (DEPTH),
      .OUT_REG(1'b0)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(in_valid),
      .wr_addr({cur_slot, cur_index}),
      .wr_data(in_word),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Read flags, lined up with the read data
  logic rd_valid;
  logic rd_token;
  logic rd_first;
  logic rd_pivot;
  logic rd_bubble;
  logic rd_final;

  always_ff @(posedge clk) begin
    if (!rst_n) rd_valid <= 1'b0;
    else rd_valid <= seq_busy;
  end

  always_ff @(posedge clk) begin
    rd_token  <= seq_token;
    rd_first  <= seq_first;
    rd_pivot  <= seq_is_pivot;
    rd_bubble <= seq_token && !job.active;
    rd_final  <= job.active ? seq_token : (seq_pos + 1'b1 == seq_end);
  end

  // Pipeline X0 to X6
  word_t x_word[LAST+1];
  ctx_t x_ctx[LAST+1];
  word_t token_word;
  logic signed [DOT_W+2:0] dot_re[NUM_ROWS];
  logic signed [DOT_W+2:0] dot_im[NUM_ROWS];
  entry_t r2_r;
  entry_t r3_r;
  logic [NORM_W-1:0] r3_square;
  prod_t upd_re[NUM_ROWS];
  prod_t upd_im[NUM_ROWS];
  logic [NORM_W-1:0] square[NUM_ROWS];

  always_comb begin
    token_word = '0;
    token_word.side = job.side;
    token_word.is_row = 1'b1;
    token_word.stream = job.stream;
    token_word.qr_index = STREAM_W'(STEP);
    token_word.norm = job.norm;
    token_word.body.row.inv_mant = job_inv_mant;
    token_word.body.row.inv_exp = job_inv_exp;
  end

  // Valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s <= LAST; s++) x_ctx[s].valid <= 1'b0;
    end else begin
      x_ctx[0].valid <= rd_valid && !rd_bubble;
      for (int s = 1; s <= LAST; s++) x_ctx[s].valid <= x_ctx[s-1].valid;
    end
  end

  // X0, read data registered
  always_ff @(posedge clk) begin
    x_word[0] <= rd_token ? token_word : rd_data;
    x_word[0].first <= rd_first;
    x_word[0].final_word <= rd_final;
    if (!rd_token && rd_pivot) x_word[0].picked <= 1'b1;
    x_ctx[0].token <= rd_token;
    x_ctx[0].dot <= !rd_token && job.active && !rd_data.is_row && !rd_pivot;
    x_ctx[0].update <= !rd_token && job.active && !rd_data.is_row && !job.side.beamformed;
  end

  // X1, products with the pivot, and q into the row word
  always_ff @(posedge clk) begin
    x_word[1] <= x_word[0];
    if (x_ctx[0].token) begin
      for (int c = 0; c < NUM_CHAINS; c++) x_word[1].body.row.q_top[c] <= q[c];
    end
    {x_ctx[1].token, x_ctx[1].dot, x_ctx[1].update} <= {
      x_ctx[0].token, x_ctx[0].dot, x_ctx[0].update
    };
    for (int k = 0; k < NUM_ROWS; k++) begin
      logic signed [ENTRY_W:0] entry_sum;
      logic signed [DOT_W+2:0] common;
      entry_t entry;
      entry = x_word[0].body.column.entry[k];
      entry_sum = (ENTRY_W + 1)'(entry.re) + (ENTRY_W + 1)'(entry.im);
      common = q[k].re * entry_sum;
      dot_re[k] <= common - entry.im * q_diff[k];
      dot_im[k] <= common - entry.re * q_sum[k];
    end
  end

  // X2, projection r = q^H a
  always_ff @(posedge clk) begin
    logic signed [63:0] sum_re;
    logic signed [63:0] sum_im;
    sum_re = '0;
    sum_im = '0;
    for (int k = 0; k < NUM_ROWS; k++) begin
      sum_re += 64'(dot_re[k]);
      sum_im += 64'(dot_im[k]);
    end
    x_word[2] <= x_word[1];
    {x_ctx[2].token, x_ctx[2].dot, x_ctx[2].update} <= {
      x_ctx[1].token, x_ctx[1].dot, x_ctx[1].update
    };
    r2_r.re <= ENTRY_W'(saturate(shift_round(sum_re, CH_W - 1), ENTRY_W));
    r2_r.im <= ENTRY_W'(saturate(shift_round(sum_im, CH_W - 1), ENTRY_W));
  end

  // X3, r q for the update and |r|^2 for the residual
  always_ff @(posedge clk) begin
    x_word[3] <= x_word[2];
    {x_ctx[3].token, x_ctx[3].dot, x_ctx[3].update} <= {
      x_ctx[2].token, x_ctx[2].dot, x_ctx[2].update
    };
    r3_r <= r2_r;
    r3_square <= NORM_W'(square_of(r2_r.re)) + NORM_W'(square_of(r2_r.im));
    for (int k = 0; k < NUM_ROWS; k++) begin
      logic signed [ENTRY_W:0] r_sum;
      prod_t common;
      r_sum  = (ENTRY_W + 1)'(r2_r.re) + (ENTRY_W + 1)'(r2_r.im);
      common = q[k].re * r_sum;
      upd_re[k] <= common - r2_r.im * q_sum[k];
      upd_im[k] <= common - r2_r.re * q_diff[k];
    end
  end

  // X4, column update and the row accumulator
  entry_t [NUM_STREAMS-1:0] acc_cancel;
  logic [NUM_STREAMS-1:0] acc_valid;
  logic [NORM_W-1:0] acc_resid;

  always_ff @(posedge clk) begin
    x_word[4] <= x_word[3];
    {x_ctx[4].token, x_ctx[4].dot, x_ctx[4].update} <= {
      x_ctx[3].token, x_ctx[3].dot, x_ctx[3].update
    };
    if (HAS_UPDATE && x_ctx[3].update) begin
      for (int k = 0; k < NUM_ROWS; k++) begin
        entry_t entry;
        entry = x_word[3].body.column.entry[k];
        x_word[4].body.column.entry[k].re <= ENTRY_W'(saturate(
            64'(entry.re) - shift_round(64'(upd_re[k]), CH_W - 1), ENTRY_W
        ));
        x_word[4].body.column.entry[k].im <= ENTRY_W'(saturate(
            64'(entry.im) - shift_round(64'(upd_im[k]), CH_W - 1), ENTRY_W
        ));
      end
    end
    if (x_ctx[3].token) begin
      x_word[4].body.row.cancel <= acc_cancel;
      x_word[4].body.row.cancel_valid <= acc_valid;
      x_word[4].body.row.resid <= acc_resid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (x_ctx[3].valid && x_ctx[3].token)) begin
      acc_cancel <= '0;
      acc_valid  <= '0;
      acc_resid  <= '0;
    end else if (x_ctx[3].valid && x_ctx[3].dot) begin
      if (!x_word[3].side.beamformed || x_word[3].picked) begin
        acc_cancel[x_word[3].stream[STREAM_IDX_W-1:0]] <= r3_r;
        acc_valid[x_word[3].stream[STREAM_IDX_W-1:0]]  <= 1'b1;
      end else begin
        acc_resid <= acc_resid + r3_square;
      end
    end
  end

  // X5, squares of the updated entries
  always_ff @(posedge clk) begin
    x_word[5] <= x_word[4];
    {x_ctx[5].token, x_ctx[5].dot, x_ctx[5].update} <= {
      x_ctx[4].token, x_ctx[4].dot, x_ctx[4].update
    };
    for (int k = 0; k < NUM_ROWS; k++) begin
      entry_t entry;
      entry = x_word[4].body.column.entry[k];
      square[k] <= NORM_W'(square_of(entry.re)) + NORM_W'(square_of(entry.im));
    end
  end

  // X6, new norm
  always_ff @(posedge clk) begin
    logic [NORM_W-1:0] total;
    total = '0;
    for (int k = 0; k < NUM_ROWS; k++) total += square[k];
    x_word[6] <= x_word[5];
    {x_ctx[6].token, x_ctx[6].dot, x_ctx[6].update} <= {
      x_ctx[5].token, x_ctx[5].dot, x_ctx[5].update
    };
    if (HAS_UPDATE && x_ctx[5].update) x_word[6].norm <= total;
  end

  assign out_link.valid = x_ctx[LAST].valid;
  assign out_link.word  = x_word[LAST];

endmodule
