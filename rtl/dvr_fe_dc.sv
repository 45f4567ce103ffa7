// DC removal for one chain with a first-order IIR estimate. Every set has the
// rounded estimate subtracted and saturated to 12 bits, and unless hold is
// high the estimate then moves 2^-shift of the way towards the set. The shift
// starts small after a clear or a relearn, so the estimate begins as a running
// mean. Two snapshots of the estimate, taken on mark, let rewind return it to a
// value from before a packet's short training.
module dvr_fe_dc
  import dvr_pkg::*;
#(
    parameter int DC_SHIFT = 7
) (
    input  logic    clk,
    input  logic    rst_n,
    input  logic    clear,
    input  logic    hold,
    input  logic    relearn,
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
  logic update;
  logic restore;
  logic settle;

  // A cleared estimate stays fresh until its fast start is done. Rewinds and
  // marks wait for that, because a snapshot of a running mean over a few sets
  // carries enough noise to correlate at delay 16.
  assign update  = in_valid && !hold;
  assign restore = rewind && !fresh;
  assign settle  = fresh && learn_count == LEARN_DONE;
  assign settled = !fresh;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fresh <= 1'b1;
    end else if (settle) begin
      fresh <= 1'b0;
    end
  end

  // The n-th unheld set after a clear or relearn moves the estimate by 2^-K
  // with K the bit length of n, limited at DC_SHIFT
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      learn_count <= '0;
    end else if (restore) begin
      learn_count <= LEARN_DONE;
    end else if (relearn) begin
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
    if (!rst_n || clear) begin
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
  // take the estimate at the end of the fast start.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      newer_re <= '0;
      newer_im <= '0;
      older_re <= '0;
      older_im <= '0;
    end else if (restore) begin
      newer_re <= older_re;
      newer_im <= older_im;
    end else if (settle) begin
      newer_re <= acc_re;
      newer_im <= acc_im;
      older_re <= acc_re;
      older_im <= acc_im;
    end else if (mark && !fresh) begin
      newer_re <= acc_re;
      newer_im <= acc_im;
      older_re <= newer_re;
      older_im <= newer_im;
    end
  end

  // Rounded offset, one cycle behind the estimate
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      offset_re <= '0;
      offset_im <= '0;
    end else begin
      offset_re <= OFFSET_W'((acc_re + HALF) >>> FRAC);
      offset_im <= OFFSET_W'((acc_im + HALF) >>> FRAC);
    end
  end

  // Subtract and saturate
  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_sample.re <= clip(DIFF_W'(in_sample.re) - DIFF_W'(offset_re));
      out_sample.im <= clip(DIFF_W'(in_sample.im) - DIFF_W'(offset_im));
    end
  end

endmodule
