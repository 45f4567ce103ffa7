// DC removal for one chain with a first-order IIR estimate. Every set has the
// rounded estimate subtracted and saturated to 12 bits, and unless hold is
// high the estimate then moves 2^-shift of the way towards the set. The shift
// starts small after a clear or a relearn, so the estimate begins as a running
// mean, and the two snapshots take it again only once that start is done. A
// rewind returns the estimate to the older snapshot, a value from before a
// packet's short training. When the input level falls 18 dB below the level
// the estimate learned from after a start, it clears itself and starts again,
// because it has learned a packet that nobody followed.
module dvr_fe_dc
  import dvr_pkg::*;
#(
    parameter int DC_SHIFT = 7
) (
    input  logic    clk,
    input  logic    rst_n,
    input  logic    clear,
    input  logic    hold,
    input  logic    loose,
    input  logic    pause,
    input  logic    relearn,
    input  logic    raise,
    input  logic    watch,
    input  logic    mark,
    input  logic    rewind,
    input  logic    in_valid,
    input  sample_t in_sample,
    output sample_t out_sample,
    output logic    settled
);

  localparam int FRAC = 12;
  localparam int ACC_W = SAMPLE_W + FRAC;
  localparam int OFFSET_W = SAMPLE_W + 1;
  localparam int DIFF_W = SAMPLE_W + 2;
  localparam int LEARN_W = DC_SHIFT;
  localparam int SHIFT_W = $clog2(DC_SHIFT + 1);
  localparam logic [LEARN_W-1:0] LEARN_DONE = LEARN_W'(1 << (DC_SHIFT - 1));
  localparam logic signed [ACC_W-1:0] HALF = ACC_W'(1) <<< (FRAC - 1);
  localparam logic signed [DIFF_W-1:0] SAMPLE_MAX = DIFF_W'((1 <<< (SAMPLE_W - 1)) - 1);
  localparam logic signed [DIFF_W-1:0] SAMPLE_MIN = -DIFF_W'(1 <<< (SAMPLE_W - 1));

  // Level blocks of 16 sets, |I| + |Q| of the step from the set
  // before summed, so that no offset or change of offset counts. A block below
  // an eighth of the largest block since the start ends the packet, when that
  // one averaged 8 LSB or more, far above the noise at the search gain. Short
  // blocks clear the chain well before the residual of a learned body can
  // qualify a plateau, and the eighth keeps a body that fills only half the
  // band in narrow mode from clearing it.
  localparam int BLOCK_W = 4;
  localparam int STEP_W = SAMPLE_W + 1;
  localparam int LEVEL_W = STEP_W + 1 + BLOCK_W;
  localparam logic [LEVEL_W-1:0] LEVEL_MIN = LEVEL_W'(8 << BLOCK_W);

  function automatic logic signed [SAMPLE_W-1:0] clip(input logic signed [DIFF_W-1:0] value);
    if (value > SAMPLE_MAX) return SAMPLE_MAX[SAMPLE_W-1:0];
    if (value < SAMPLE_MIN) return SAMPLE_MIN[SAMPLE_W-1:0];
    return value[SAMPLE_W-1:0];
  endfunction

  logic signed [ACC_W-1:0] acc_re;
  logic signed [ACC_W-1:0] acc_im;
  logic signed [ACC_W-1:0] newer_re;
  logic signed [ACC_W-1:0] newer_im;
  logic signed [ACC_W-1:0] older_re;
  logic signed [ACC_W-1:0] older_im;
  logic signed [OFFSET_W-1:0] offset_re;
  logic signed [OFFSET_W-1:0] offset_im;
  logic signed [ACC_W:0] error_re;
  logic signed [ACC_W:0] error_im;
  logic [LEARN_W-1:0] learn_count;
  logic [SHIFT_W-1:0] shift;
  logic fresh;
  logic stale;
  logic start_done;
  logic held;
  logic update;
  logic restore;
  logic settle;
  logic take;
  logic restart;
  logic signed [SAMPLE_W-1:0] clean_re;
  logic signed [SAMPLE_W-1:0] clean_im;

  // A cleared estimate stays fresh until its fast start is done, and the
  // snapshots stay stale until the fast start of the last clear or relearn is
  // done. Rewinds and marks wait for that, because a stale snapshot holds the
  // value that the start was to discard, and a mean of a few sets carries
  // enough noise to correlate at delay 16. A relearn in the cycle of a rewind
  // wins.
  // A pause holds a settled estimate at its full shift, because another chain's
  // fast start may be running over a packet that nobody follows. A relearn
  // goes on, so that it is done before the search starts. A loose hold (a
  // packet tail with no rewind owed) does not hold a stale estimate either,
  // which would otherwise keep a mean of a few sets, or the value that its
  // start was to discard, in the raw stream for the whole tail.
  assign start_done = learn_count == LEARN_DONE && !relearn;
  assign held       = hold && !(loose && stale);
  assign update     = in_valid && !held && !(pause && !fresh && learn_count == LEARN_DONE);
  assign restore    = rewind && !stale && !relearn;
  assign settle     = fresh && start_done;
  assign take       = stale && start_done;
  assign settled    = !fresh;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      fresh <= 1'b1;
    end else if (settle) begin
      fresh <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart || relearn) begin
      stale <= 1'b1;
    end else if (take) begin
      stale <= 1'b0;
    end
  end

  // The n-th unheld set after a clear or relearn moves the estimate by 2^-K
  // with K the bit length of n, limited at DC_SHIFT
  always_ff @(posedge clk) begin
    if (!rst_n || restart || relearn) begin
      learn_count <= '0;
    end else if (update && learn_count != LEARN_DONE) begin
      learn_count <= learn_count + 1'b1;
    end
  end

  always_comb begin
    shift = '0;
    for (int b = 0; b < LEARN_W; b++) begin
      if (learn_count[b]) shift = SHIFT_W'(b + 1);
    end
  end

  // Estimate update
  assign error_re = (ACC_W + 1)'($signed({in_sample.re, FRAC'(0)})) - (ACC_W + 1)'(acc_re);
  assign error_im = (ACC_W + 1)'($signed({in_sample.im, FRAC'(0)})) - (ACC_W + 1)'(acc_im);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      acc_re <= '0;
      acc_im <= '0;
    end else if (restore) begin
      acc_re <= older_re;
      acc_im <= older_im;
    end else if (update) begin
      acc_re <= acc_re + ACC_W'(error_re >>> shift);
      acc_im <= acc_im + ACC_W'(error_im >>> shift);
    end
  end

  // Snapshots, the older one is between one and two mark periods old. Both
  // take the estimate at the end of every fast start.
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      newer_re <= '0;
      newer_im <= '0;
      older_re <= '0;
      older_im <= '0;
    end else if (restore) begin
      newer_re <= older_re;
      newer_im <= older_im;
    end else if (take) begin
      newer_re <= acc_re;
      newer_im <= acc_im;
      older_re <= acc_re;
      older_im <= acc_im;
    end else if (mark && !stale) begin
      newer_re <= acc_re;
      newer_im <= acc_im;
      older_re <= newer_re;
      older_im <= newer_im;
    end
  end

  // Rounded offset, one cycle behind the estimate
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      offset_re <= '0;
      offset_im <= '0;
    end else begin
      offset_re <= OFFSET_W'((acc_re + HALF) >>> FRAC);
      offset_im <= OFFSET_W'((acc_im + HALF) >>> FRAC);
    end
  end

  // Subtract and saturate. The set that a fast start begins with replaces the
  // estimate and leaves as 0, because its residual against the estimate that
  // the start discards would stay in the detector's delay-16 products for up
  // to 48 sets after the set itself.
  logic first_set;

  assign first_set = update && learn_count == '0;
  assign clean_re  = clip(DIFF_W'(in_sample.re) - DIFF_W'(offset_re));
  assign clean_im  = clip(DIFF_W'(in_sample.im) - DIFF_W'(offset_im));

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_sample.re <= first_set ? '0 : clean_re;
      out_sample.im <= first_set ? '0 : clean_im;
    end
  end

  // Level watch. It runs from every clear, relearn or start of the search to
  // the next rewind and measures every set after the first one the estimate
  // learns from. Only a block of learned sets can raise the peak, but any
  // block can end it, because a learned body often ends while a tail or
  // another chain's fast start holds this chain. A start of the search keeps
  // a running watch's peak, because the search's tail then holds the chain
  // for as long as the body lasts. So does a relearn that raises the gain,
  // because it often follows the end of the body that had pushed the gain
  // down, and a fresh peak would hide the fall.
  logic watching;
  logic keep_peak;
  logic measure;
  logic block_learned;
  logic learned_all;
  logic block_end;
  logic gone;
  logic [BLOCK_W-1:0] block_count;
  sample_t last_sample;
  logic [STEP_W:0] magnitude;
  logic [LEVEL_W-1:0] block_sum;
  logic [LEVEL_W-1:0] block_total;
  logic [LEVEL_W-1:0] block_peak;

  function automatic logic [STEP_W-1:0] step_size(input logic signed [SAMPLE_W-1:0] now,
                                                  input logic signed [SAMPLE_W-1:0] earlier);
    logic signed [STEP_W-1:0] step;
    step = STEP_W'(now) - STEP_W'(earlier);
    return step < 0 ? STEP_W'(-step) : STEP_W'(step);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) last_sample <= '0;
    else if (in_valid) last_sample <= in_sample;
  end

  assign magnitude = (STEP_W + 1)'(step_size(in_sample.re, last_sample.re)) +
      (STEP_W + 1)'(step_size(in_sample.im, last_sample.im));
  assign measure = watching && in_valid && learn_count != '0 && !relearn;
  assign learned_all = block_learned && update;
  assign block_total = block_sum + LEVEL_W'(magnitude);
  assign block_end = measure && block_count == '1;
  assign gone = block_end && block_peak >= LEVEL_MIN && {block_total, 3'b000} < {3'b000, block_peak};
  assign restart = clear || gone;
  assign keep_peak = watching && !restart && (raise || !relearn);

  always_ff @(posedge clk) begin
    if (!rst_n || restart || watch || relearn) begin
      watching <= 1'b1;
      block_count <= '0;
      block_sum <= '0;
      block_learned <= 1'b1;
      if (!rst_n || !keep_peak) block_peak <= '0;
    end else if (rewind) begin
      watching <= 1'b0;
    end else if (measure) begin
      block_count <= block_count + 1'b1;
      block_sum <= block_end ? '0 : block_total;
      block_learned <= block_end || learned_all;
      if (block_end && learned_all && block_total > block_peak) block_peak <= block_total;
    end
  end

endmodule
