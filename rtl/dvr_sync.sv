// Timing and frequency acquisition. The coarse correlation from the detector
// goes through the CORDIC and sets the NCO, the T2 against T1 correlation at
// the found boundary gives the fine correction through the same CORDIC, and the
// 1-bit matched filter is searched for the 16-position window of maximum energy
// around the expected end of T1. Inside that window the first path of T2 is the
// earliest position at ACQ.FINE_FRACTION/16 of the peak, the last path the latest
// pair of neighbouring positions at half the largest pair or single position at
// half the peak, where a pair 5 or 6 after the first path also needs an output at
// 9/16 of the peak or passing pairs back to 4 after the first path. The boundary
// is placed a body and a small backoff ahead of
// the latest of them, once the filter's strongest 8 positions show more energy
// than noise gives.
module dvr_sync
  import dvr_pkg::*;
#(
    parameter  int NUM_CHAINS = 4,
    localparam int CORR_W     = 32
) (
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */  // the detector, AGC and packet fields belong to other units
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    dvr_sample_if.dst rot_in,

    input logic                     det_valid,
    input logic        [      31:0] det_index,
    input logic signed [CORR_W-1:0] early_corr_re,
    input logic signed [CORR_W-1:0] early_corr_im,

    input logic                     coarse_valid,
    input logic        [      31:0] coarse_index,
    input logic signed [CORR_W-1:0] coarse_corr_re,
    input logic signed [CORR_W-1:0] coarse_corr_im,

    input logic acq_abort,

    output logic signed [FREQ_W-1:0] nco_freq,
    output logic                     nco_update,
    output logic                     fine_valid,
    output logic signed [FREQ_W-1:0] nco_fine,
    output logic signed [FREQ_W-1:0] nco_jump,

    output logic        boundary_valid,
    output logic [31:0] boundary_index,
    output logic        acq_timeout
);

  localparam int MF_W = 14;
  localparam int SQUARE_W = 2 * MF_W;
  localparam int ENERGY_W = SQUARE_W + 4;
  localparam int SPAN_W = SQUARE_W + 3;
  localparam int WINDOW = 16;

  // The search starts this far ahead of the expected T2. A late detection puts
  // the coarse boundary up to about 25 sets late, and T2 must then still lie
  // inside the search, or a window of header outputs after it can win. The
  // end, 35 after the expected T2, serves a hidden falling edge, which puts the
  // coarse boundary up to about 31 sets early.
  localparam int SEARCH_LEAD = 28;
  localparam int WINDOWS = 49;
  localparam int LAST_COUNT = WINDOWS + WINDOW - 2;

  localparam int COUNT_W = 6;
  localparam int PAIR_W = MF_W + 1;
  localparam int BACK_W = 5;
  localparam int FINE_DELAY = FFT_SIZE;
  localparam int FINE_LEN = FFT_SIZE;
  localparam int HISTORY = 64;
  localparam int FINE_W = CORR_W + 2;

  // The boundary is placed this far ahead of the first path, inside the guard
  localparam int BACKOFF = 2;

  // Legacy cyclic shifts put copies of T2 up to 6 positions ahead of the real
  // one, so the boundary also backs off from the last path. The hard limiter
  // splits a copy's peak between neighbours and its sidelobes pass a fraction
  // of a single peak, so the last path is taken on sums of two neighbouring
  // outputs, at half the largest sum and at most LAST_SPAN after the first path.
  localparam int LAST_FRACTION = 8;
  localparam int LAST_SPAN = 6;
  localparam int LAST_BACKOFF = 4;

  // A weaker copy can miss the pair fraction when the first copy's peak is
  // split, so a single output at half the peak up to SINGLE_SPAN after the
  // first path counts as well. It backs off one more than a pair, which keeps
  // the boundary from passing the first path on a sidelobe.
  localparam int SINGLE_FRACTION = 8;
  localparam int SINGLE_SPAN = 5;
  localparam int SINGLE_BACKOFF = 5;

  // Behind two strong paths 2 apart the limiter's sidelobes can pair up to half of
  // the largest pair 6 to 9 positions after the first path, past a null at 4, with
  // no output near half the peak. So a pair from STRONG_FROM after the first path
  // counts only with an output at STRONG_FRACTION/16 of the peak, or when every
  // pair from STRONG_FROM - 1 after the first path up to it passes as well, as
  // the copies of several antennas give.
  localparam int STRONG_FRACTION = 9;
  localparam int STRONG_FROM = 5;

  // A first path lies at most this far ahead of the window peak. At 3 dB a noise
  // value further ahead can pass the fraction of the peak, while the paths of
  // the channel lie within a few positions of it.
  localparam int REACH = 4;

  // The legacy cyclic shifts of up to four transmit antennas split the peak over
  // copies up to 6 positions apart, so the acquisition test sums the squared
  // outputs over 8 positions instead of looking at the peak. The bounds are the
  // rms over the span, summed over chains, that noise alone exceeds in one search
  // in a thousand (one in 30 with one chain).
  localparam int SPAN = 8;
  localparam int SPAN_RMS_1 = 195;
  localparam int SPAN_RMS_2 = 364;
  localparam int SPAN_RMS_3 = 507;
  localparam int SPAN_RMS_4 = 644;

  localparam int PROD_W = 2 * SAMPLE_W + 1;
  localparam int PSUM_W = PROD_W + CHAIN_W;
  localparam int NORM_W = 16;
  localparam int LEAD_W = 5;
  localparam int FILL_W = 7;

  // Our set count trails the NCO by about this many sets
  localparam int NCO_LEAD = 3;

  logic enable;
  logic accept;
  typedef enum logic [1:0] {
    ANGLE_EARLY,
    ANGLE_COARSE,
    ANGLE_FINE
  } angle_e;

  logic cordic_valid;
  angle_e cordic_kind;
  logic [1:0] cordic_user;
  logic cordic_fine;
  logic cordic_coarse;
  logic cordic_early;
  logic [31:0] index;

  assign enable = cfg.enable;

  // A slip insert repeats a set in the very next cycle, but the correlators
  // need three cycles per set. The repeat is counted and kept out of them,
  // which costs nothing because slips only happen after acquisition.
  logic [1:0] set_gap;
  logic       spaced;

  assign spaced = set_gap == 2'd3;
  assign accept = rot_in.valid && enable && spaced;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) set_gap <= 2'd3;
    else if (accept) set_gap <= 2'd1;
    else if (!spaced) set_gap <= set_gap + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) index <= '0;
    else if (rot_in.valid) index <= index + 1'b1;
  end

  // Matched filter
  logic mf_valid;
  logic [31:0] mf_position;
  logic [MF_W-1:0] mf_value;

  dvr_sync_mf #(
      .NUM_CHAINS(NUM_CHAINS)
  ) mf (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .chain_mask  (cfg.chain_mask[NUM_CHAINS-1:0]),
      .in_valid    (accept),
      .in_data     (rot_in.data[NUM_CHAINS-1:0]),
      .in_index    (index),
      .out_valid   (mf_valid),
      .out_position(mf_position),
      .out_value   (mf_value)
  );

  // Delay-64 correlation over 64 products
  logic [FILL_W-1:0] fill;
  logic [5:0] delay_ptr;
  sample_t [NUM_CHAINS-1:0] delayed1;
  sample_t [NUM_CHAINS-1:0] sample1;
  logic [5:0] index1;
  logic product_on1;
  logic subtract_on1;
  logic [4:1] fine_stage;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      fill <= '0;
      delay_ptr <= '0;
      fine_stage <= '0;
    end else begin
      fine_stage <= {fine_stage[3:1], accept};
      if (accept) begin
        delay_ptr <= delay_ptr + 1'b1;
        if (fill != '1) fill <= fill + 1'b1;
      end
    end
  end

  // A product whose older set the NCO turned before the coarse estimate took
  // effect would mix two frequencies into the fine sum, so it is left out.
  logic [FILL_W-1:0] since_coarse;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      since_coarse <= '1;
    end else if (det_valid || (cordic_valid && cordic_coarse)) begin
      since_coarse <= '0;
    end else if (accept && since_coarse != '1) begin
      since_coarse <= since_coarse + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      sample1 <= rot_in.data[NUM_CHAINS-1:0];
      index1 <= index[5:0];
      product_on1 <= fill >= FILL_W'(FINE_DELAY) && since_coarse >= FILL_W'(FINE_DELAY + NCO_LEAD);
      subtract_on1 <= fill >= FILL_W'(FINE_LEN);
    end
  end

  // A macro in both builds, so its output is registered
  dvr_ram_2p #(
      .WIDTH  (NUM_CHAINS * 2 * SAMPLE_W),
      .DEPTH  (FINE_DELAY),
      .OUT_REG(1'b1)
  ) delay_line (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (accept),
      .wr_addr(delay_ptr),
      .wr_data(rot_in.data[NUM_CHAINS-1:0]),
      .rd_en  (accept),
      .rd_addr(delay_ptr),
      .rd_data(delayed1)
  );

  logic signed [PSUM_W-1:0] product_re1;
  logic signed [PSUM_W-1:0] product_im1;
  logic signed [PSUM_W-1:0] part_re2;
  logic signed [PSUM_W-1:0] part_im2;
  logic signed [PSUM_W-1:0] product_re2;
  logic signed [PSUM_W-1:0] product_im2;
  logic [5:0] index2;
  logic subtract_on2;
  logic [NUM_CHAINS-1:0] mask2;
  logic [2*PSUM_W-1:0] old3;
  logic signed [FINE_W-1:0] fine_re;
  logic signed [FINE_W-1:0] fine_im;
  logic [5:0] index3;
  logic fine_ready;

  // A set holds still in sample1 and delayed1 for three cycles, so one product
  // set per group of two chains takes the first member in stage 2 and the
  // second in stage 3. The product line moves in stage 4, once the sum is
  // complete.
  localparam int GROUP = 2;
  localparam int MULTS = (NUM_CHAINS + GROUP - 1) / GROUP;

  logic [MULTS-1:0] member_on;
  logic signed [MULTS-1:0][PROD_W-1:0] member_re;
  logic signed [MULTS-1:0][PROD_W-1:0] member_im;

  for (genvar m = 0; m < MULTS; m++) begin : g_mult
    sample_t newest;
    sample_t older;

    // Chain of the member in turn
    always_comb begin
      newest = sample1[m*GROUP];
      older = delayed1[m*GROUP];
      member_on[m] = cfg.chain_mask[m*GROUP];
      for (int g = 1; g < GROUP; g++) begin
        if (fine_stage[2+g]) begin
          newest = sample1[m*GROUP+g];
          older = delayed1[m*GROUP+g];
          member_on[m] = m * GROUP + g < NUM_CHAINS && mask2[m*GROUP+g];
        end
      end
    end

    assign member_re[m] = PROD_W'(newest.re * older.re) + PROD_W'(newest.im * older.im);
    assign member_im[m] = PROD_W'(newest.im * older.re) - PROD_W'(newest.re * older.im);
  end

  always_comb begin
    product_re1 = '0;
    product_im1 = '0;
    for (int m = 0; m < MULTS; m++) begin
      if (member_on[m]) begin
        product_re1 = product_re1 + PSUM_W'($signed(member_re[m]));
        product_im1 = product_im1 + PSUM_W'($signed(member_im[m]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fine_stage[2]) begin
      part_re2 <= product_on1 ? product_re1 : '0;
      part_im2 <= product_on1 ? product_im1 : '0;
      mask2 <= cfg.chain_mask[NUM_CHAINS-1:0];
      index2 <= index1;
      subtract_on2 <= subtract_on1;
    end
    if (fine_stage[3]) begin
      product_re2 <= part_re2 + (product_on1 ? product_re1 : '0);
      product_im2 <= part_im2 + (product_on1 ? product_im1 : '0);
    end
  end

  // The product line is a shift register, which takes about a third of the
  // cells of an addressed array in flops
  logic [2*PSUM_W-1:0] product_line[FINE_LEN];

  always_ff @(posedge clk) begin
    if (fine_stage[4]) begin
      product_line[0] <= {product_re2, product_im2};
      for (int k = 1; k < FINE_LEN; k++) product_line[k] <= product_line[k-1];
    end
  end

  assign old3 = product_line[FINE_LEN-1];

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      fine_re <= '0;
      fine_im <= '0;
      fine_ready <= 1'b0;
    end else begin
      fine_ready <= fine_stage[4];
      if (fine_stage[4]) begin
        fine_re <= fine_re + FINE_W'(product_re2) - (subtract_on2 ? FINE_W'($signed(
            old3[2*PSUM_W-1:PSUM_W]
        )) : '0);
        fine_im <= fine_im + FINE_W'(product_im2) - (subtract_on2 ? FINE_W'($signed(
            old3[PSUM_W-1:0]
        )) : '0);
        index3 <= index2[5:0];
      end
    end
  end

  // The fine correlation of each set is kept for 64 sets. The one ending at the
  // last sample of T2 is read and held whenever a window becomes the best,
  // because a boundary at the start of the search has left the history by the
  // time the search ends.
  logic found;
  logic fine_take;
  logic [31:0] best_start;
  logic fine_read;
  logic fine_loaded;
  logic [5:0] fine_end;
  logic [2*CORR_W-1:0] fine_history;
  logic [2*CORR_W-1:0] best_fine;

  dvr_ram_2p #(
      .WIDTH(2 * CORR_W),
      .DEPTH(HISTORY)
  ) fine_line (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (fine_ready),
      .wr_addr(index3),
      .wr_data({CORR_W'(fine_re >>> (FINE_W - CORR_W)), CORR_W'(fine_im >>> (FINE_W - CORR_W))}),
      .rd_en  (fine_read),
      .rd_addr(fine_end),
      .rd_data(fine_history)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fine_loaded <= 1'b0;
      fine_take   <= 1'b0;
    end else begin
      fine_loaded <= fine_read;
      fine_take   <= found;
    end
  end

  always_ff @(posedge clk) begin
    if (fine_loaded) best_fine <= fine_history;
  end

  // Acquisition state
  logic acquiring;
  logic searching;
  logic [31:0] deadline;
  logic deadline_reached;
  logic [31:0] search_first;
  logic decide;

  // CORDIC input. From the detection until the coarse estimate every set takes
  // the running coarse sum, which keeps an early estimate in the NCO that the
  // coarse one replaces. The fine correction comes last.
  logic norm_valid;
  angle_e norm_kind;
  logic early_on;
  logic early_take;
  logic coarse_take;
  logic coarse_wait;

  // The CORDIC takes an input at most every other cycle, so a coarse estimate
  // right after an early one waits a cycle. Its correlation holds until the
  // next falling edge.
  assign coarse_take = ((coarse_valid && acquiring) || coarse_wait) && !norm_valid;
  assign early_take  = early_on && accept && !coarse_valid && !coarse_wait && !norm_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable || det_valid) begin
      coarse_wait <= 1'b0;
    end else begin
      coarse_wait <= ((coarse_valid && acquiring) || coarse_wait) && norm_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      early_on <= 1'b0;
    end else if (det_valid) begin
      early_on <= 1'b1;
    end else if (coarse_valid || acq_abort || acq_timeout || !acquiring) begin
      early_on <= 1'b0;
    end
  end
  logic signed [CORR_W-1:0] norm_re;
  logic signed [CORR_W-1:0] norm_im;
  logic [LEAD_W-1:0] lead;
  logic [LEAD_W-1:0] shift;
  logic [CORR_W-1:0] spread;
  logic cordic_in_valid;
  angle_e cordic_in_kind;
  logic signed [NORM_W-1:0] cordic_x;
  logic signed [NORM_W-1:0] cordic_y;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      norm_valid <= 1'b0;
      cordic_in_valid <= 1'b0;
    end else begin
      norm_valid <= early_take || coarse_take || fine_take;
      cordic_in_valid <= norm_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (early_take) begin
      norm_re   <= early_corr_re;
      norm_im   <= early_corr_im;
      norm_kind <= ANGLE_EARLY;
    end else if (coarse_take) begin
      norm_re   <= coarse_corr_re;
      norm_im   <= coarse_corr_im;
      norm_kind <= ANGLE_COARSE;
    end else if (fine_take) begin
      norm_re   <= best_fine[2*CORR_W-1:CORR_W];
      norm_im   <= best_fine[CORR_W-1:0];
      norm_kind <= ANGLE_FINE;
    end
  end

  // Shift both parts until the larger fits in 14 bits and a sign
  always_comb begin
    spread = (norm_re ^ (norm_re <<< 1)) | (norm_im ^ (norm_im <<< 1));
    lead   = '0;
    for (int i = 0; i < CORR_W; i++) begin
      if (spread[i]) lead = LEAD_W'(i);
    end
    shift = (lead > LEAD_W'(NORM_W - 3)) ? lead - LEAD_W'(NORM_W - 3) : '0;
  end

  always_ff @(posedge clk) begin
    if (norm_valid) begin
      cordic_x <= NORM_W'(norm_re >>> shift);
      cordic_y <= NORM_W'(norm_im >>> shift);
      cordic_in_kind <= norm_kind;
    end
  end

  logic [PHASE_W-1:0] cordic_phase;

  assign cordic_kind   = angle_e'(cordic_user);
  assign cordic_fine   = cordic_kind == ANGLE_FINE;
  assign cordic_coarse = cordic_kind == ANGLE_COARSE;
  assign cordic_early  = cordic_kind == ANGLE_EARLY;

  /* verilator lint_off PINCONNECTEMPTY */  // only the angle is used
  dvr_cordic #(
      .DATA_W(NORM_W),
      .ITER  (16),
      .USER_W(2)
  ) cordic (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (cordic_in_valid),
      .in_vector (1'b1),
      .in_x      (cordic_x),
      .in_y      (cordic_y),
      .in_phase  ('0),
      .in_user   (cordic_in_kind),
      .out_valid (cordic_valid),
      .out_vector(),
      .out_x     (),
      .out_y     (),
      .out_phase (cordic_phase),
      .out_user  (cordic_user)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Angle of the delay-16 correlation is 16 x 2 pi x CFO, of the delay-64 one 64 x 2 pi x CFO.
  // A detection returns the NCO to 0, and about 8 sets later it follows the
  // early estimates from the detector's running coarse sum until the coarse
  // estimate replaces them. The previous packet's frequency never reaches the
  // new packet's sets, and the coarse update, which can land at the start of T1,
  // changes the frequency only by the last few products of the sum. Records take
  // no early estimate, because it comes without nco_update.
  //
  // The fine correction is held until the guard of header symbol 1 (FINE_AT
  // sets from the start of T1), so that no window sees the NCO change. With it
  // the NCO phase jumps by the correction times the sets since the middle of
  // T1 and T2, so header symbol 1 and everything after it keep the phase of the
  // legacy estimate, as if coarse and fine had run from there. Header symbol 0
  // still runs at the coarse frequency, and the tracker predicts its phase.
  localparam int FINE_AT = 216;
  localparam int LEGACY_MIDDLE = FFT_SIZE;
  localparam int JUMP_SPAN_W = 10;
  localparam int JUMP_W = FREQ_W + JUMP_SPAN_W + 1;

  logic fine_held;
  logic signed [FREQ_W-1:0] fine_step;
  logic [31:0] since_t1;
  logic [31:0] since_middle;
  logic [JUMP_SPAN_W-1:0] jump_span;
  logic fine_due;

  assign since_t1 = index + 32'(NCO_LEAD) - boundary_index;
  assign since_middle = since_t1 - 32'(LEGACY_MIDDLE);
  assign jump_span = (since_middle >= 32'(1 << JUMP_SPAN_W)) ? '1 : JUMP_SPAN_W'(since_middle);
  assign fine_due = fine_held && !since_t1[31] && since_t1 >= 32'(FINE_AT);

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      fine_held <= 1'b0;
    end else if (det_valid || fine_due) begin
      fine_held <= 1'b0;
    end else if (cordic_valid && cordic_fine) begin
      fine_held <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cordic_valid && cordic_fine) fine_step <= FREQ_W'($signed(cordic_phase)) <<< 2;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nco_freq   <= '0;
      nco_update <= 1'b0;
      fine_valid <= 1'b0;
    end else begin
      nco_update <= 1'b0;
      fine_valid <= 1'b0;
      if (det_valid) begin
        nco_freq <= '0;
      end else if (cordic_valid && cordic_early) begin
        nco_freq <= FREQ_W'($signed(cordic_phase)) <<< 4;
      end else if (cordic_valid && cordic_coarse) begin
        nco_freq   <= FREQ_W'($signed(cordic_phase)) <<< 4;
        nco_update <= 1'b1;
      end else if (fine_due) begin
        nco_freq   <= nco_freq + fine_step;
        nco_update <= 1'b1;
        fine_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fine_due) begin
      nco_fine <= fine_step;
      nco_jump <= FREQ_W'(JUMP_W'(fine_step) * JUMP_W'(jump_span));
    end
  end

  // Search input: value, its square, shifted into the 16-position line
  logic take0;
  logic [MF_W-1:0] value0;
  logic [SQUARE_W-1:0] square0;
  logic [31:0] position0;
  logic [31:0] offset;
  logic [COUNT_W-1:0] count0;

  assign offset = mf_position - search_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take0 <= 1'b0;
    end else begin
      take0 <= mf_valid && searching && offset <= 32'(LAST_COUNT);
    end
  end

  always_ff @(posedge clk) begin
    if (mf_valid) begin
      value0 <= mf_value;
      square0 <= mf_value * mf_value;
      position0 <= mf_position;
      count0 <= COUNT_W'(offset);
    end
  end

  logic [WINDOW-1:0][MF_W-1:0] line;
  logic [WINDOW-1:0][SQUARE_W-1:0] square_line;
  logic [ENERGY_W-1:0] energy;
  logic [SPAN_W-1:0] span_energy;
  logic [SPAN_W-1:0] span_next;
  logic [SPAN_W-1:0] span_best;
  logic eval1;
  logic last1;
  logic [31:0] position1;

  assign span_next = span_energy + SPAN_W'(square0) - SPAN_W'(square_line[SPAN-1]);

  always_ff @(posedge clk) begin
    if (!rst_n || coarse_valid) begin
      line <= '0;
      square_line <= '0;
      energy <= '0;
      span_energy <= '0;
      span_best <= '0;
      eval1 <= 1'b0;
      last1 <= 1'b0;
    end else begin
      eval1 <= take0 && count0 >= COUNT_W'(WINDOW - 1);
      last1 <= take0 && count0 == COUNT_W'(LAST_COUNT);
      if (take0) begin
        line <= {line[WINDOW-2:0], value0};
        square_line <= {square_line[WINDOW-2:0], square0};
        energy <= energy + ENERGY_W'(square0) - ENERGY_W'(square_line[WINDOW-1]);
        span_energy <= span_next;
        if (span_next > span_best) span_best <= span_next;
        position1 <= position0;
      end
    end
  end

  // Window peak and largest pair, then the first path and the pairs at the
  // last-path fraction, then the boundary offset
  logic [MF_W-1:0] peak_now;
  logic [3:0] peak_index_now;
  logic [PAIR_W-1:0] pair_peak_now;
  logic [MF_W-1:0] peak2;
  logic [3:0] peak_index2;
  logic [PAIR_W-1:0] pair_peak2;
  logic [ENERGY_W-1:0] energy2;
  logic [31:0] position2;
  logic eval2;
  logic last2;

  // Pairwise maximum trees, four levels. A tie goes to the earlier position.
  logic [WINDOW-1:0][MF_W-1:0] tree;
  logic [WINDOW-1:0][3:0] tree_index;
  logic [WINDOW-1:0][PAIR_W-1:0] pair;
  logic [WINDOW-1:0][PAIR_W-1:0] pair_tree;

  always_comb begin
    tree = line;
    for (int i = 0; i < WINDOW; i++) tree_index[i] = 4'(i);
    for (int width = WINDOW / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        if (tree[2*i] > tree[2*i+1]) begin
          tree[i] = tree[2*i];
          tree_index[i] = tree_index[2*i];
        end else begin
          tree[i] = tree[2*i+1];
          tree_index[i] = tree_index[2*i+1];
        end
      end
    end
    peak_now = tree[0];
    peak_index_now = tree_index[0];
  end

  // Pair k holds the outputs k and k + 1 positions before the newest one
  always_comb begin
    for (int k = 0; k < WINDOW - 1; k++) pair[k] = PAIR_W'(line[k]) + PAIR_W'(line[k+1]);
    pair[WINDOW-1] = '0;
    pair_tree = pair;
    for (int width = WINDOW / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        pair_tree[i] = (pair_tree[2*i] > pair_tree[2*i+1]) ? pair_tree[2*i] : pair_tree[2*i+1];
      end
    end
    pair_peak_now = pair_tree[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eval2 <= 1'b0;
      last2 <= 1'b0;
    end else begin
      eval2 <= eval1 && searching;
      last2 <= last1 && searching;
    end
  end

  always_ff @(posedge clk) begin
    if (eval1) begin
      peak2 <= peak_now;
      peak_index2 <= peak_index_now;
      pair_peak2 <= pair_peak_now;
      energy2 <= energy;
      position2 <= position1;
    end
  end

  logic [MF_W+3:0] level2;
  logic [PAIR_W+3:0] pair_level2;
  logic [MF_W+3:0] single_level2;
  logic [MF_W+3:0] strong_level2;
  logic [3:0] earliest2;
  logic [WINDOW-2:0] late_mask2;
  logic [WINDOW-1:0] single_mask2;
  logic [WINDOW-1:0] strong_mask2;
  logic [3:0] earliest3;
  logic [WINDOW-2:0] late_mask3;
  logic [WINDOW-1:0] single_mask3;
  logic [WINDOW-1:0] strong_mask3;
  logic [ENERGY_W-1:0] energy3;
  logic [31:0] position3;
  logic eval3;
  logic last3;

  // The packet's own fraction, taken with its snapshot
  logic [3:0] fine_fraction;

  always_ff @(posedge clk) begin
    if (det_valid) fine_fraction <= cfg.fine_fraction;
  end

  assign level2 = (MF_W + 4)'(peak2) * (MF_W + 4)'(fine_fraction);
  assign pair_level2 = (PAIR_W + 4)'(pair_peak2) * (PAIR_W + 4)'(LAST_FRACTION);
  assign single_level2 = (MF_W + 4)'(peak2) * (MF_W + 4)'(SINGLE_FRACTION);
  assign strong_level2 = (MF_W + 4)'(peak2) * (MF_W + 4)'(STRONG_FRACTION);

  always_comb begin
    earliest2 = '0;
    for (int i = 0; i < WINDOW; i++) begin
      if ({line[i], 4'd0} >= level2 && 5'(i) <= 5'(peak_index2) + 5'(REACH)) earliest2 = 4'(i);
    end
    for (int k = 0; k < WINDOW - 1; k++) late_mask2[k] = {pair[k], 4'd0} >= pair_level2;
    for (int i = 0; i < WINDOW; i++) single_mask2[i] = {line[i], 4'd0} >= single_level2;
    for (int i = 0; i < WINDOW; i++) strong_mask2[i] = {line[i], 4'd0} >= strong_level2;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eval3 <= 1'b0;
      last3 <= 1'b0;
    end else begin
      eval3 <= eval2 && searching;
      last3 <= last2 && searching;
    end
  end

  always_ff @(posedge clk) begin
    if (eval2) begin
      earliest3    <= earliest2;
      late_mask3   <= late_mask2;
      single_mask3 <= single_mask2;
      strong_mask3 <= strong_mask2;
      energy3      <= energy2;
      position3    <= position2;
    end
  end

  // Newest pair at the fraction that starts at most LAST_SPAN positions after
  // the first path, and newest single output at half the peak at most
  // SINGLE_SPAN after it. The boundary lies BACKOFF before the first path,
  // LAST_BACKOFF before the last pair's first output or SINGLE_BACKOFF before
  // that single output, whichever is latest.
  logic [WINDOW:0] late_run;
  logic [BACK_W-1:0] pair_offset;
  logic [WINDOW-2:0] pair_backed;
  logic [BACK_W-1:0] first_back;
  logic [BACK_W-1:0] last_back;
  logic [BACK_W-1:0] single_back;
  logic [BACK_W-1:0] path_back;
  logic [BACK_W-1:0] back3;
  logic [BACK_W-1:0] back4;
  logic [ENERGY_W-1:0] energy4;
  logic [31:0] position4;
  logic eval4;
  logic last4;

  always_comb begin
    late_run = {2'b00, late_mask3};
    for (int k = 0; k < WINDOW - 1; k++) begin
      pair_offset = BACK_W'(earliest3) - BACK_W'(k + 1);
      pair_backed[k] = pair_offset < BACK_W'(STRONG_FROM) || strong_mask3[k] || strong_mask3[k+1] ||
          late_run[k+1] && (pair_offset == BACK_W'(STRONG_FROM) || late_run[k+2]);
    end

    first_back = BACK_W'(earliest3) + BACK_W'(BACKOFF);
    last_back  = first_back;
    for (int k = WINDOW - 2; k >= 0; k--) begin
      if (late_mask3[k] && pair_backed[k] && BACK_W'(k) + 1'b1 <= BACK_W'(earliest3) &&
          BACK_W'(k) + BACK_W'(1 + LAST_SPAN) >= BACK_W'(earliest3))
        last_back = BACK_W'(k) + BACK_W'(1 + LAST_BACKOFF);
    end
    single_back = first_back;
    for (int i = WINDOW - 1; i >= 0; i--) begin
      if (single_mask3[i] && BACK_W'(i) <= BACK_W'(earliest3) &&
          BACK_W'(i) + BACK_W'(SINGLE_SPAN) >= BACK_W'(earliest3))
        single_back = BACK_W'(i) + BACK_W'(SINGLE_BACKOFF);
    end
    path_back = (last_back < first_back) ? last_back : first_back;
    back3 = (single_back < path_back) ? single_back : path_back;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eval4 <= 1'b0;
      last4 <= 1'b0;
    end else begin
      eval4 <= eval3 && searching;
      last4 <= last3 && searching;
    end
  end

  always_ff @(posedge clk) begin
    if (eval3) begin
      back4     <= back3;
      energy4   <= energy3;
      position4 <= position3;
    end
  end

  // Running best window
  logic [ENERGY_W-1:0] best_energy;
  logic [SPAN_W-1:0] bound;
  logic [2:0] chains_on;

  always_comb begin
    chains_on = '0;
    for (int c = 0; c < NUM_CHAINS; c++) chains_on = chains_on + 3'(cfg.chain_mask[c]);
  end

  always_ff @(posedge clk) begin
    case (chains_on)
      3'd1: bound <= SPAN_W'(SPAN * SPAN_RMS_1 * SPAN_RMS_1);
      3'd2: bound <= SPAN_W'(SPAN * SPAN_RMS_2 * SPAN_RMS_2);
      3'd3: bound <= SPAN_W'(SPAN * SPAN_RMS_3 * SPAN_RMS_3);
      3'd4: bound <= SPAN_W'(SPAN * SPAN_RMS_4 * SPAN_RMS_4);
      default: bound <= '1;
    endcase
  end

  logic better;
  logic [31:0] candidate;

  assign better = eval4 && (energy4 > best_energy || best_energy == '0);
  assign candidate = position4 - 32'(back4);
  assign fine_read = better;
  assign fine_end = candidate[5:0] + 6'(FFT_SIZE - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || coarse_valid) begin
      best_energy <= '0;
      best_start  <= '0;
    end else if (better) begin
      best_energy <= energy4;
      best_start  <= candidate;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) decide <= 1'b0;
    else decide <= last4 && searching;
  end

  assign found = decide && span_best >= bound;

  // Acquisition window from the detection. The first set acquisition takes
  // already lies past the detection, so the deadline counts as reached at or
  // after it, and a window of 0 times out at once.
  assign deadline_reached = $signed(index - deadline) >= 0;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      acquiring <= 1'b0;
      searching <= 1'b0;
      deadline <= '0;
      search_first <= '0;
      acq_timeout <= 1'b0;
      boundary_valid <= 1'b0;
    end else begin
      acq_timeout <= 1'b0;
      boundary_valid <= 1'b0;
      if (det_valid) begin
        acquiring <= 1'b1;
        searching <= 1'b0;
        deadline  <= det_index + {20'd0, cfg.acq_window, 4'd0};
      end else if (acq_abort) begin
        acquiring <= 1'b0;
        searching <= 1'b0;
      end else if (acquiring) begin
        if (coarse_valid) begin
          searching <= 1'b1;
          search_first <= coarse_index + 32'(LTF_GI + FFT_SIZE - SEARCH_LEAD);
        end
        if (decide) searching <= 1'b0;
        if (found) begin
          acquiring <= 1'b0;
          boundary_valid <= 1'b1;
        end else if (accept && deadline_reached) begin
          acquiring   <= 1'b0;
          searching   <= 1'b0;
          acq_timeout <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (found) boundary_index <= best_start - 32'(FFT_SIZE);
  end

endmodule
