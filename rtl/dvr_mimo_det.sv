// MIMO detector, one stream row per cycle. A reader takes the header and data
// slots from the FD buffer in completion order, pairs each with its phase and
// ramp and hands us the 48 received vectors. For every vector we read its
// coefficient rows in detection order once prep has written them for the
// right pass, form z = F y on NUM_CHAINS complex multipliers, turn z back by
// the common phase and SCO ramp with a phasor computed alongside, then
// subtract the sliced decisions of the streams already detected. Soft symbols
// leave with their SINR through a FIFO whose free space is reserved before a
// subcarrier starts.
module dvr_mimo_det
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS  = MAX_CHAINS,
    parameter int NUM_STREAMS = MAX_STREAMS
) (
    input logic clk,
    input logic rst_n,

    dvr_event_if.dst   slot_done,
    dvr_fdrd_if.reader fd_rd,
    dvr_pkt_if.unit    pkt,

    input logic                    corr_valid,
    input logic      [  TAG_W-1:0] corr_tag,
    input sym_kind_e               corr_kind,
    input logic      [  SYM_W-1:0] corr_index,
    input logic      [PHASE_W-1:0] corr_phase,
    input logic      [PHASE_W-1:0] corr_ramp,

           dvr_coef_if.det                               coef,
           dvr_soft_if.src                               soft_out,
    output logic                                         sinr_mean_valid,
    output logic           [NUM_STREAMS-1:0][SINR_W-1:0] sinr_mean,
    output logic           [      TAG_W-1:0]             sinr_mean_tag
);

  localparam int ROW_ADDR_W = $clog2(NUM_DATA_SC * NUM_STREAMS);
  localparam int FIFO_DEPTH = 48;
  localparam int CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam int STORE_LATENCY = 2;
  localparam int CMULT_LATENCY = 4;
  localparam int PHASOR_W = 17;
  localparam int PHASOR_FRAC = 15;
  localparam int PROD_W = 2 * BIN_W + 1;
  localparam int SUM_W = PROD_W + 2;
  localparam int CANCEL_FRAC = 10;
  localparam int Z_W = SOFT_W + 6;
  localparam int PRIME_FRAC = 14;
  localparam int PRIME_W = CH_W + PRIME_FRAC - CANCEL_FRAC + 1;
  localparam int WIDE_W = Z_W + 5;
  localparam int PRIME_SHIFT = 15 + CANCEL_FRAC - PRIME_FRAC;
  localparam int DECISION_W = 4;
  // Cancellation terms by detection step, the last step needs none
  localparam int CANCEL_SLOTS = (NUM_STREAMS > 1) ? NUM_STREAMS - 1 : 1;
  localparam int MEAN_W = SINR_W + 6;
  localparam int MEAN_SUM_W = MEAN_W + 13;
  // 2^18 / 48, rounded
  localparam int MEAN_SCALE = 5461;
  localparam int MEAN_SHIFT = 18;

  typedef struct packed {
    bin_t [NUM_CHAINS-1:0] y;
    logic [SC_IDX_W-1:0]   subcarrier;
    logic [STREAM_W-1:0]   step;
    logic [STREAM_W-1:0]   nss_m1;
    logic                  last;
    logic [TAG_W-1:0]      tag;
    modulation_e           modulation;
    logic [PHASE_W-1:0]    angle;
  } ctx_t;

  typedef struct packed {
    logic signed [PRIME_W-1:0] re;
    logic signed [PRIME_W-1:0] im;
  } prime_t;

  typedef struct packed {
    prime_t [CANCEL_SLOTS-1:0] cancel;
    logic [SINR_W-1:0]         sinr;
    logic [STREAM_W-1:0]       stream;
    logic [STREAM_W-1:0]       step;
    logic [STREAM_W-1:0]       nss_m1;
    logic [SC_IDX_W-1:0]       subcarrier;
    logic                      last;
    logic [TAG_W-1:0]          tag;
    modulation_e               modulation;
  } payload_t;

  typedef struct packed {
    soft_t               data;
    logic [SINR_W-1:0]   sinr;
    logic [STREAM_W-1:0] stream;
    logic [SC_IDX_W-1:0] subcarrier;
    modulation_e         modulation;
    logic                last;
    logic                symbol_end;
    logic [TAG_W-1:0]    tag;
  } out_t;

  // Signed frequency index of a data subcarrier
  function automatic logic signed [6:0] frequency_of(input logic [SC_IDX_W-1:0] subcarrier);
    int sc;
    logic signed [6:0] frequency;
    sc = int'(subcarrier);
    if (sc < NUM_DATA_SC / 2) frequency = 7'(sc - 26 + int'(sc >= 5) + int'(sc >= 18));
    else frequency = 7'(sc - 23 + int'(sc >= 30) + int'(sc >= 43));
    return frequency;
  endfunction

  // Unit-power scale and decision thresholds at 2, 4 and 6, Q.12
  function automatic logic [15:0] scale_of(input modulation_e mode);
    case (mode)
      MOD_BPSK:  return 16'd32767;
      MOD_QPSK:  return 16'd23170;
      MOD_QAM16: return 16'd10362;
      default:   return 16'd5056;
    endcase
  endfunction

  function automatic logic [15:0] threshold_of(input modulation_e mode, input int level);
    int unit;
    case (mode)
      MOD_BPSK:  unit = 4096;
      MOD_QPSK:  unit = 2896;
      MOD_QAM16: unit = 1295;
      default:   unit = 632;
    endcase
    return 16'(unit * 2 * level);
  endfunction

  function automatic int top_level_of(input modulation_e mode);
    case (mode)
      MOD_QAM16: return 1;
      MOD_QAM64: return 3;
      default:   return 0;
    endcase
  endfunction

  function automatic logic signed [DECISION_W-1:0] slice(input logic signed [WIDE_W-1:0] value,
                                                         input modulation_e mode);
    int level;
    level = 0;
    for (int m = 1; m <= 3; m++) begin
      if (value >= 0 && value >= WIDE_W'(threshold_of(mode, m))) level = m;
      if (value < 0 && value < -WIDE_W'(threshold_of(mode, m))) level = m;
    end
    if (level > top_level_of(mode)) level = top_level_of(mode);
    return value < 0 ? -DECISION_W'(2 * level + 1) : DECISION_W'(2 * level + 1);
  endfunction

  // Received vectors from the FD buffer
  logic y_valid;
  logic y_ready;
  bin_t [NUM_CHAINS-1:0] y_data;
  logic [SC_IDX_W-1:0] y_subcarrier;
  logic y_last;
  logic [TAG_W-1:0] y_tag;
  logic y_legacy;
  logic [STREAM_W-1:0] y_nss_m1;
  modulation_e y_modulation;
  logic [PHASE_W-1:0] y_phase;
  logic [PHASE_W-1:0] y_ramp;

  dvr_mimo_det_reader #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_reader (
      .clk(clk),
      .rst_n(rst_n),
      .slot_done(slot_done),
      .fd_rd(fd_rd),
      .pkt(pkt),
      .corr_valid(corr_valid),
      .corr_tag(corr_tag),
      .corr_kind(corr_kind),
      .corr_index(corr_index),
      .corr_phase(corr_phase),
      .corr_ramp(corr_ramp),
      .vec_valid(y_valid),
      .vec_ready(y_ready),
      .vec_data(y_data),
      .vec_subcarrier(y_subcarrier),
      .vec_last(y_last),
      .vec_tag(y_tag),
      .vec_legacy(y_legacy),
      .vec_nss_m1(y_nss_m1),
      .vec_modulation(y_modulation),
      .vec_phase(y_phase),
      .vec_ramp(y_ramp)
  );

  // Issue: one row read per cycle once the rows of the right pass and the
  // FIFO space are there
  logic issue_busy;
  logic [STREAM_W-1:0] issue_step;
  ctx_t issue_ctx;
  logic [ROW_ADDR_W-1:0] issue_base;
  logic [CREDIT_W-1:0] in_flight;
  logic rows_ready;
  logic room;
  logic take;
  logic read;
  logic pop;

  assign rows_ready = coef.wr_tag == y_tag && coef.wr_legacy == y_legacy &&
      int'(coef.rows_written) >= (int'(y_subcarrier) + 1) * (int'(y_nss_m1) + 1);
  assign room = int'(in_flight) + int'(y_nss_m1) + 1 <= FIFO_DEPTH;
  assign y_ready = rst_n && rows_ready && room && (!issue_busy || issue_step == issue_ctx.nss_m1);
  assign take = y_valid && y_ready;
  assign read = issue_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_busy <= 1'b0;
      issue_step <= '0;
    end else if (take) begin
      issue_busy <= 1'b1;
      issue_step <= '0;
    end else if (issue_busy) begin
      issue_step <= issue_step + 1'b1;
      if (issue_step == issue_ctx.nss_m1) issue_busy <= 1'b0;
    end
  end

  // Ramp times the frequency index, built up from subcarrier 0 on because the
  // subcarriers of a symbol are taken in order. The index steps by 2 over the
  // pilots and over DC.
  logic [PHASE_W-1:0] ramp_term;
  logic [PHASE_W-1:0] ramp_last;

  always_comb begin
    if (y_subcarrier == '0) begin
      ramp_term = -((y_ramp << 4) + (y_ramp << 3) + (y_ramp << 1));
    end else if (frequency_of(y_subcarrier) - frequency_of(y_subcarrier - 1'b1) == 7'sd2) begin
      ramp_term = ramp_last + (y_ramp << 1);
    end else begin
      ramp_term = ramp_last + y_ramp;
    end
  end

  // First row of the subcarrier, subcarrier x N_ss, built up the same way
  logic [ROW_ADDR_W-1:0] row_base;

  assign row_base = (y_subcarrier == '0) ? '0 : issue_base + ROW_ADDR_W'(y_nss_m1) + 1'b1;

  always_ff @(posedge clk) begin
    if (take) ramp_last <= ramp_term;
  end

  always_ff @(posedge clk) begin
    if (take) begin
      issue_ctx.y <= y_data;
      issue_ctx.subcarrier <= y_subcarrier;
      issue_ctx.nss_m1 <= y_nss_m1;
      issue_ctx.step <= '0;
      issue_ctx.last <= y_last;
      issue_ctx.tag <= y_tag;
      issue_ctx.modulation <= y_modulation;
      issue_ctx.angle <= y_phase + ramp_term;
      issue_base <= row_base;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) in_flight <= '0;
    else in_flight <= in_flight + (take ? CREDIT_W'(y_nss_m1) + 1'b1 : '0) - CREDIT_W'(pop);
  end

  assign coef.rd_valid = read;
  assign coef.rd_addr  = issue_base + ROW_ADDR_W'(issue_step);

  // Row context lined up with the store output
  ctx_t read_ctx[STORE_LATENCY];

  always_ff @(posedge clk) begin
    read_ctx[0] <= issue_ctx;
    read_ctx[0].step <= issue_step;
    for (int s = 1; s < STORE_LATENCY; s++) read_ctx[s] <= read_ctx[s-1];
  end

  // z = F y at full precision
  logic prod_valid[NUM_CHAINS];
  logic signed [PROD_W-1:0] prod_re[NUM_CHAINS];
  logic signed [PROD_W-1:0] prod_im[NUM_CHAINS];
  /* verilator lint_off UNUSEDSIGNAL */  // side data and status of the shared blocks
  logic [0:0] prod_user[NUM_CHAINS];

  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain
    dvr_cmult #(
        .A_W(CH_W),
        .B_W(BIN_W),
        .OUT_W(PROD_W),
        .SHIFT(0),
        .USER_W(1)
    ) u_cmult (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(coef.rd_data_valid),
        .in_conj(1'b0),
        .in_a_re(coef.rd_row.filter[c].re),
        .in_a_im(coef.rd_row.filter[c].im),
        .in_b_re(read_ctx[STORE_LATENCY-1].y[c].re),
        .in_b_im(read_ctx[STORE_LATENCY-1].y[c].im),
        .in_user(1'b0),
        .out_valid(prod_valid[c]),
        .out_re(prod_re[c]),
        .out_im(prod_im[c]),
        .out_user(prod_user[c])
    );
  end

  // Cancellation terms scaled to the constellation and kept by detection
  // step. A row at step j needs the terms of the j streams detected before it
  // on its subcarrier, so SCALERS complex scalers serve the rows. The last row
  // of a four-stream subcarrier needs three and hands its third to the next
  // cycle, whose row is a step 0 row with none.
  localparam int SCALERS = (NUM_STREAMS > 1) ? NUM_STREAMS / 2 : 1;
  localparam int SPILLS = CANCEL_SLOTS - SCALERS;
  localparam int DETECTED = (NUM_STREAMS > CANCEL_SLOTS) ? NUM_STREAMS : CANCEL_SLOTS;
  localparam int DETECTED_W = (DETECTED > 1) ? $clog2(DETECTED) : 1;

  function automatic prime_t scale_term(input chan_t term, input modulation_e mode);
    prime_t scaled;
    scaled.re = PRIME_W
        '((term.re * $signed({1'b0, scale_of(mode)}) + (1 <<< (PRIME_SHIFT - 1))) >>> PRIME_SHIFT);
    scaled.im = PRIME_W
        '((term.im * $signed({1'b0, scale_of(mode)}) + (1 <<< (PRIME_SHIFT - 1))) >>> PRIME_SHIFT);
    return scaled;
  endfunction

  logic [STREAM_W-1:0] row_step;
  modulation_e row_modulation;
  logic [STREAM_W-1:0] detected[DETECTED];
  logic spill_valid;
  chan_t spill_term[SPILLS > 0 ? SPILLS : 1];
  logic [STREAM_W-1:0] spill_step;
  modulation_e spill_modulation;

  assign row_step = read_ctx[STORE_LATENCY-1].step;
  assign row_modulation = read_ctx[STORE_LATENCY-1].modulation;

  // Streams of the earlier rows of the subcarrier, and the terms left over
  always_ff @(posedge clk) begin
    if (!rst_n) spill_valid <= 1'b0;
    else spill_valid <= coef.rd_data_valid && int'(row_step) > SCALERS;
  end

  always_ff @(posedge clk) begin
    if (coef.rd_data_valid) detected[DETECTED_W'(row_step)] <= coef.rd_row.stream;
    spill_step <= row_step;
    spill_modulation <= row_modulation;
    for (int k = 0; k < SPILLS; k++) spill_term[k] <= coef.rd_row.cancel[detected[SCALERS+k]];
  end

  // Row fields lined up with the products. The terms of a row are taken from
  // the store's read in stage 0 and scaled into stage 1, as the spilled terms
  // are, so that the scaling multiplier starts from flops and not from the
  // read data.
  payload_t row_pipe[CMULT_LATENCY];
  logic [5:0] shift_pipe[CMULT_LATENCY];
  chan_t row_term[SCALERS];

  always_ff @(posedge clk) begin
    for (int k = 0; k < SCALERS; k++) row_term[k] <= coef.rd_row.cancel[detected[k]];
  end

  always_ff @(posedge clk) begin
    row_pipe[0].cancel <= '0;
    row_pipe[0].sinr <= coef.rd_row.sinr;
    row_pipe[0].stream <= coef.rd_row.stream;
    row_pipe[0].step <= read_ctx[STORE_LATENCY-1].step;
    row_pipe[0].nss_m1 <= read_ctx[STORE_LATENCY-1].nss_m1;
    row_pipe[0].subcarrier <= read_ctx[STORE_LATENCY-1].subcarrier;
    row_pipe[0].last <= read_ctx[STORE_LATENCY-1].last;
    row_pipe[0].tag <= read_ctx[STORE_LATENCY-1].tag;
    row_pipe[0].modulation <= row_modulation;
    shift_pipe[0] <= coef.rd_row.shift;
    for (int s = 1; s < CMULT_LATENCY; s++) begin
      row_pipe[s]   <= row_pipe[s-1];
      shift_pipe[s] <= shift_pipe[s-1];
    end
    for (int k = 0; k < SCALERS; k++) begin
      if (k < int'(row_pipe[0].step)) begin
        row_pipe[1].cancel[k] <= scale_term(row_term[k], row_pipe[0].modulation);
      end
    end
    for (int k = 0; k < SPILLS; k++) begin
      if (spill_valid && SCALERS + k < int'(spill_step)) begin
        row_pipe[1].cancel[SCALERS+k] <= scale_term(spill_term[k], spill_modulation);
      end
    end
  end

  // Sum over chains, then the row shift back to Q.12
  logic sum_valid;
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  payload_t sum_row;
  logic [5:0] sum_shift;
  logic z_valid;
  logic signed [Z_W-1:0] z_re;
  logic signed [Z_W-1:0] z_im;
  payload_t z_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
      z_valid   <= 1'b0;
    end else begin
      sum_valid <= prod_valid[0];
      z_valid   <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [SUM_W-1:0] total_re;
    logic signed [SUM_W-1:0] total_im;
    total_re = '0;
    total_im = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      total_re += SUM_W'(prod_re[c]);
      total_im += SUM_W'(prod_im[c]);
    end
    sum_re <= total_re;
    sum_im <= total_im;
    sum_row <= row_pipe[CMULT_LATENCY-1];
    sum_shift <= shift_pipe[CMULT_LATENCY-1];
  end

  function automatic logic signed [Z_W-1:0] shift_soft(input logic signed [SUM_W-1:0] value,
                                                       input logic [5:0] shift);
    logic signed [SUM_W:0] rounded;
    logic signed [SUM_W:0] limit;
    logic signed [Z_W-1:0] result;
    rounded = (shift == 0) ? (SUM_W + 1)'(value) :
        ((SUM_W + 1)'(value) + ((SUM_W + 1)'(1) <<< (shift - 1))) >>> shift;
    limit = (SUM_W + 1)'((1 << (Z_W - 1)) - 1);
    result = Z_W'(rounded);
    if (rounded > limit) result = Z_W'(limit);
    if (rounded < -limit - 1) result = Z_W'(-limit - 1);
    return result;
  endfunction

  always_ff @(posedge clk) begin
    z_re  <= shift_soft(sum_re, sum_shift);
    z_im  <= shift_soft(sum_im, sum_shift);
    z_row <= sum_row;
  end

  // Phasor of the row's angle, ready in the same cycle as its z. It starts
  // with the products, because both take six cycles from there.
  logic signed [PHASOR_W-1:0] phasor_re;
  logic signed [PHASOR_W-1:0] phasor_im;

  dvr_mimo_det_phasor u_phasor (
      .clk   (clk),
      .angle (read_ctx[STORE_LATENCY-1].angle),
      .cosine(phasor_re),
      .sine  (phasor_im)
  );

  // Common phase and SCO ramp removed, z times the conjugate phasor
  logic fifo_in_ready;
  logic fifo_full;
  logic fifo_empty;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic rot_valid;
  logic signed [Z_W:0] rot_x;
  logic signed [Z_W:0] rot_y;
  payload_t rot_row;

  dvr_cmult #(
      .A_W(Z_W),
      .B_W(PHASOR_W),
      .OUT_W(Z_W + 1),
      .SHIFT(PHASOR_FRAC),
      .USER_W($bits(payload_t))
  ) u_rotate (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(z_valid),
      .in_conj(1'b1),
      .in_a_re(z_re),
      .in_a_im(z_im),
      .in_b_re(phasor_re),
      .in_b_im(phasor_im),
      .in_user(z_row),
      .out_valid(rot_valid),
      .out_re(rot_x),
      .out_im(rot_y),
      .out_user(rot_row)
  );

  // Ordered cancellation and slicing. This stage closes the loop from one
  // stream's decision to the next row, so it must stay a single cycle.
  // Decisions are kept by step, and the terms of later steps are zero.
  logic signed [DECISION_W-1:0] decision_re[CANCEL_SLOTS];
  logic signed [DECISION_W-1:0] decision_im[CANCEL_SLOTS];
  logic signed [WIDE_W-1:0] cancelled_re;
  logic signed [WIDE_W-1:0] cancelled_im;
  logic signed [DECISION_W-1:0] new_re;
  logic signed [DECISION_W-1:0] new_im;

  always_comb begin
    logic signed [WIDE_W+2:0] known_re;
    logic signed [WIDE_W+2:0] known_im;
    known_re = (WIDE_W + 3)'(1) <<< (PRIME_FRAC - SOFT_FRAC - 1);
    known_im = known_re;
    for (int k = 0; k < CANCEL_SLOTS; k++) begin
      known_re += (WIDE_W + 3)'(rot_row.cancel[k].re) * (WIDE_W + 3)'(decision_re[k]) -
          (WIDE_W + 3)'(rot_row.cancel[k].im) * (WIDE_W + 3)'(decision_im[k]);
      known_im += (WIDE_W + 3)'(rot_row.cancel[k].re) * (WIDE_W + 3)'(decision_im[k]) +
          (WIDE_W + 3)'(rot_row.cancel[k].im) * (WIDE_W + 3)'(decision_re[k]);
    end
    cancelled_re = WIDE_W'(rot_x) - WIDE_W'(known_re >>> (PRIME_FRAC - SOFT_FRAC));
    cancelled_im = WIDE_W'(rot_y) - WIDE_W'(known_im >>> (PRIME_FRAC - SOFT_FRAC));
    new_re = slice(cancelled_re, rot_row.modulation);
    new_im = rot_row.modulation == MOD_BPSK ? '0 : slice(cancelled_im, rot_row.modulation);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < CANCEL_SLOTS; k++) begin
        decision_re[k] <= '0;
        decision_im[k] <= '0;
      end
    end else if (rot_valid) begin
      for (int k = 0; k < CANCEL_SLOTS; k++) begin
        if (STREAM_W'(k) == rot_row.step) begin
          decision_re[k] <= new_re;
          decision_im[k] <= new_im;
        end
      end
    end
  end

  function automatic logic signed [SOFT_W-1:0] saturate_soft(input logic signed [WIDE_W-1:0] value);
    logic signed [SOFT_W-1:0] result;
    result = SOFT_W'(value);
    if (value > WIDE_W'((1 << (SOFT_W - 1)) - 1)) result = SOFT_W'((1 << (SOFT_W - 1)) - 1);
    if (value < -WIDE_W'(1 << (SOFT_W - 1))) result = SOFT_W'(-(1 << (SOFT_W - 1)));
    return result;
  endfunction

  // Output FIFO
  logic out_push;
  out_t out_entry;
  out_t out_head;

  always_ff @(posedge clk) begin
    if (!rst_n) out_push <= 1'b0;
    else out_push <= rot_valid;
  end

  always_ff @(posedge clk) begin
    out_entry.data.re <= saturate_soft(cancelled_re);
    out_entry.data.im <= saturate_soft(cancelled_im);
    out_entry.sinr <= rot_row.sinr;
    out_entry.stream <= rot_row.stream;
    out_entry.subcarrier <= rot_row.subcarrier;
    out_entry.modulation <= rot_row.modulation;
    // Every stream's row of the last subcarrier ends that stream's symbol in
    // its own deinterleaver, the final row ends the symbol here
    out_entry.last <= rot_row.last;
    out_entry.symbol_end <= rot_row.last && rot_row.step == rot_row.nss_m1;
    out_entry.tag <= rot_row.tag;
  end

  logic out_valid;
  logic out_drop;

  dvr_fifo #(
      .WIDTH($bits(out_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(out_push),
      .in_ready(fifo_in_ready),
      .in_data(out_entry),
      .out_valid(out_valid),
      .out_ready(soft_out.ready || out_drop),
      .out_data(out_head),
      .full(fifo_full),
      .empty(fifo_empty),
      .count(fifo_count)
  );

  // Rows of a flushed tag still inside are counted per tag and dropped at
  // the FIFO head, so rows of other packets in front of them still leave.
  // The head of a tag flushed in this very cycle is held back as well.
  logic [CREDIT_W-1:0] held  [MAX_PACKETS];
  logic [CREDIT_W-1:0] doomed[MAX_PACKETS];

  assign out_drop = out_valid && (doomed[out_head.tag] != '0 ||
      (pkt.flush_valid && pkt.flush_tag == out_head.tag));
  assign pop = out_valid && (soft_out.ready || out_drop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < MAX_PACKETS; t++) begin
        held[t]   <= '0;
        doomed[t] <= '0;
      end
    end else begin
      for (int t = 0; t < MAX_PACKETS; t++) begin
        logic [CREDIT_W-1:0] count;
        count = held[t] + ((take && y_tag == TAG_W'(t)) ? CREDIT_W'(y_nss_m1) + 1'b1 : '0) -
            CREDIT_W'(pop && out_head.tag == TAG_W'(t));
        held[t] <= count;
        if (pkt.flush_valid && pkt.flush_tag == TAG_W'(t)) doomed[t] <= count;
        else if (out_drop && out_head.tag == TAG_W'(t) && doomed[t] != '0)
          doomed[t] <= doomed[t] - 1'b1;
      end
    end
  end

  assign soft_out.valid = out_valid && !out_drop;
  assign soft_out.data = out_head.data;
  assign soft_out.sinr = out_head.sinr;
  assign soft_out.stream = out_head.stream;
  assign soft_out.subcarrier = out_head.subcarrier;
  assign soft_out.modulation = out_head.modulation;
  assign soft_out.last = out_head.last;
  assign soft_out.tag = out_head.tag;

  // Mean SINR per stream over the symbol's 48 subcarriers, taken as the soft
  // symbols leave so that a flushed symbol never reports one. Each row SINR is
  // scaled by 2^18 / 48 as it leaves, one stream per cycle, and the sums only
  // need the rounding shift at the end.
  logic delivered;
  logic symbol_open;
  logic [MEAN_SUM_W-1:0] sinr_scaled;
  logic [MEAN_SUM_W-1:0] sinr_sum[NUM_STREAMS];

  assign delivered   = soft_out.valid && soft_out.ready;
  assign sinr_scaled = MEAN_SUM_W'(out_head.sinr) * MEAN_SUM_W'(MEAN_SCALE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sinr_mean_valid <= 1'b0;
      symbol_open <= 1'b0;
      for (int s = 0; s < NUM_STREAMS; s++) sinr_sum[s] <= '0;
    end else begin
      sinr_mean_valid <= 1'b0;
      if (delivered) begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          if (STREAM_W'(s) == out_head.stream)
            sinr_sum[s] <= (symbol_open ? sinr_sum[s] : '0) + sinr_scaled;
          else if (!symbol_open) sinr_sum[s] <= '0;
        end
        symbol_open <= !out_head.symbol_end;
        sinr_mean_valid <= out_head.symbol_end;
      end else if (out_drop) begin
        symbol_open <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (delivered && out_head.symbol_end) begin
      sinr_mean_tag <= out_head.tag;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        logic [MEAN_SUM_W-1:0] total;
        total = (STREAM_W'(s) == out_head.stream) ? sinr_scaled : '0;
        if (symbol_open) total += sinr_sum[s];
        sinr_mean[s] <= SINR_W'((total + MEAN_SUM_W'(1 << (MEAN_SHIFT - 1))) >> MEAN_SHIFT);
      end
    end
  end

endmodule
