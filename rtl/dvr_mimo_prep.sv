// Detector preparation for one data subcarrier every 2 x N_ss cycles. In
// basic mode we run a sorted modified Gram-Schmidt QR on [H; sigma I],
// weakest column first. In beamformed mode the same datapath orders the
// streams by power and projects without updating, which gives D^-2 M^H and
// the terms of M^H M. The QR steps of successive subcarriers share one
// datapath on a fixed schedule within the 2 x N_ss cycle frame, and a row
// stage turns every step into a coefficient row of the store.
module dvr_mimo_prep
  import dvr_pkg::*;
  import dvr_mimo_prep_pkg::*;
#(
    parameter int NUM_CHAINS  = MAX_CHAINS,
    parameter int NUM_STREAMS = MAX_STREAMS
) (
    input logic            clk,
    input logic            rst_n,
          dvr_chmat_if.dst chmat,
          dvr_coef_if.prep coef
);

  localparam int ROW_ADDR_W = $clog2(NUM_DATA_SC * NUM_STREAMS);
  localparam int FRAME_POS_W = $clog2(2 * NUM_STREAMS);
  // A matrix waits 9 cycles for sigma, so at most 5 are queued
  localparam int FIFO_DEPTH = 6;
  localparam int INFLIGHT_W = 7;

  typedef chan_t [NUM_STREAMS-1:0][NUM_CHAINS-1:0] matrix_t;

  typedef struct packed {
    matrix_t h;
    side_t   side;
  } input_t;

  // Input pacing. A subcarrier is taken only at the start of a frame of
  // 2 x N_ss cycles, so that its steps fall into the planned phases. A
  // change of stream count or mode waits until the last subcarrier has
  // left, because the plans of two configurations do not interleave.
  logic [FRAME_POS_W-1:0] phase;
  logic [INFLIGHT_W-1:0] inflight;
  logic [STREAM_W-1:0] cfg_nss_m1;
  logic cfg_beamformed;
  logic same_cfg;
  logic take;
  logic qr_done;
  input_t in_entry;

  assign same_cfg = chmat.nss_m1 == cfg_nss_m1 && chmat.beamformed == cfg_beamformed;
  assign chmat.ready = rst_n && (inflight == '0 || (phase == '0 && same_cfg));
  assign take = chmat.valid && chmat.ready && !chmat.pilot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
      inflight <= '0;
      cfg_nss_m1 <= '0;
      cfg_beamformed <= 1'b0;
    end else begin
      if (take) begin
        cfg_nss_m1 <= chmat.nss_m1;
        cfg_beamformed <= chmat.beamformed;
      end
      if (take && inflight == '0) phase <= FRAME_POS_W'(1);
      else if (int'(phase) == 2 * int'(cfg_nss_m1) + 1) phase <= '0;
      else phase <= phase + 1'b1;
      inflight <= inflight + INFLIGHT_W'(take) - INFLIGHT_W'(qr_done);
    end
  end

  always_comb begin
    in_entry.h = chmat.data;
    in_entry.side.subcarrier = chmat.subcarrier;
    in_entry.side.tag = chmat.tag;
    in_entry.side.last = chmat.last;
    in_entry.side.legacy = chmat.legacy;
    in_entry.side.nss_m1 = chmat.nss_m1;
    in_entry.side.beamformed = chmat.beamformed;
    in_entry.side.noise_var = chmat.noise_var;
  end

  // Sigma from the noise variance, matrix waits in a FIFO meanwhile
  logic sigma_valid;
  logic [MANT_W-1:0] sigma_mant;
  logic signed [EXPO_W-1:0] sigma_exp;
  logic sigma_zero;
  input_t fifo_out;
  /* verilator lint_off UNUSEDSIGNAL */  // the pacing keeps the FIFO from filling
  logic [0:0] sigma_user;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_full;
  logic fifo_empty;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dvr_rsqrt #(
      .IN_W(RADICAND_W),
      .IN_FRAC(0),
      .MANT_W(MANT_W),
      .EXPONENT_W(EXPO_W),
      .USER_W(1)
  ) u_sigma (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(take),
      .in_data(noise_radicand(chmat.noise_var)),
      .in_user(1'b0),
      .out_valid(sigma_valid),
      .out_mant(sigma_mant),
      .out_exp(sigma_exp),
      .out_zero(sigma_zero),
      .out_user(sigma_user)
  );

  dvr_fifo #(
      .WIDTH  ($bits(input_t)),
      .DEPTH  (FIFO_DEPTH),
      .USE_RAM(1'b0)
  ) u_wait (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(take),
      .in_ready(fifo_in_ready),
      .in_data(in_entry),
      .out_valid(fifo_out_valid),
      .out_ready(sigma_valid),
      .out_data(fifo_out),
      .full(fifo_full),
      .empty(fifo_empty),
      .count(fifo_count)
  );

  // Column serializer
  logic ser_busy;
  logic [STREAM_W-1:0] ser_pos;
  matrix_t ser_h;
  side_t ser_side;
  logic [RADICAND_W+MANT_W-1:0] sigma_prod;
  logic signed [EXPO_W-1:0] ser_sigma_exp;
  logic signed [NOISE_EXP_W-1:0] ser_noise_half;
  logic signed [ENTRY_W-1:0] sigma;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ser_busy <= 1'b0;
      ser_pos  <= '0;
    end else if (sigma_valid) begin
      ser_busy <= 1'b1;
      ser_pos  <= '0;
    end else if (ser_busy) begin
      ser_pos <= ser_pos + 1'b1;
      if (ser_pos == ser_side.nss_m1) ser_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sigma_valid) begin
      ser_h <= fifo_out.h;
      ser_side <= fifo_out.side;
      sigma_prod <= sigma_zero ? '0 : noise_radicand(fifo_out.side.noise_var) * sigma_mant;
      ser_sigma_exp <= sigma_exp;
      ser_noise_half <= fifo_out.side.noise_var.exponent >>> 1;
    end
  end

  assign sigma = ENTRY_W'(saturate(
      shift_round(
          64'(sigma_prod), MANT_W - 1 - ENTRY_FRAC - int'(ser_noise_half) - int'(ser_sigma_exp)
      ),
      ENTRY_W
  ));

  // Column words, then their norms. The word registers sit in link
  // instances, which carry the word format for our parameters.
  localparam int NUM_ROWS = NUM_CHAINS + NUM_STREAMS;

  dvr_mimo_prep_link_if #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) col ();
  dvr_mimo_prep_link_if #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) sq ();
  dvr_mimo_prep_link_if #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) link[2] ();

  logic [NORM_W-1:0] square[NUM_ROWS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col.valid <= 1'b0;
      sq.valid <= 1'b0;
      link[0].valid <= 1'b0;
    end else begin
      col.valid <= ser_busy;
      sq.valid <= col.valid;
      link[0].valid <= sq.valid;
    end
  end

  always_ff @(posedge clk) begin
    col.word <= '0;
    col.word.side <= ser_side;
    col.word.first <= ser_pos == '0;
    col.word.final_word <= ser_pos == ser_side.nss_m1;
    col.word.stream <= ser_pos;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      col.word.body.column.entry[c].re <= ENTRY_W'(ser_h[ser_pos][c].re) <<< ENTRY_FRAC;
      col.word.body.column.entry[c].im <= ENTRY_W'(ser_h[ser_pos][c].im) <<< ENTRY_FRAC;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (!ser_side.beamformed && STREAM_W'(s) == ser_pos)
        col.word.body.column.entry[NUM_CHAINS+s].re <= sigma;
    end
  end

  always_ff @(posedge clk) begin
    sq.word <= col.word;
    for (int k = 0; k < NUM_ROWS; k++) begin
      entry_t entry;
      entry = col.word.body.column.entry[k];
      square[k] <= NORM_W'(square_of(entry.re)) + NORM_W'(square_of(entry.im));
    end
  end

  always_ff @(posedge clk) begin
    logic [NORM_W-1:0] total;
    total = '0;
    for (int k = 0; k < NUM_ROWS; k++) total += square[k];
    link[0].word <= sq.word;
    link[0].word.norm <= total;
  end

  // QR steps
  dvr_mimo_prep_qr #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_qr (
      .clk(clk),
      .rst_n(rst_n),
      .in_link(link[0]),
      .out_link(link[1]),
      .done(qr_done)
  );

  // Coefficient rows
  logic [SHIFT_W-1:0] wr_shift;

  dvr_mimo_prep_row #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS),
      .ROW_ADDR_W (ROW_ADDR_W)
  ) u_row (
      .clk(clk),
      .rst_n(rst_n),
      .in_link(link[1]),
      .wr_valid(coef.wr_valid),
      .wr_addr(coef.wr_addr),
      .wr_stream(coef.wr_row.stream),
      .wr_filter(coef.wr_row.filter),
      .wr_cancel(coef.wr_row.cancel),
      .wr_sinr(coef.wr_row.sinr),
      .wr_shift(wr_shift),
      .wr_done(coef.wr_done),
      .wr_first(coef.wr_first),
      .wr_tag(coef.wr_tag),
      .wr_legacy(coef.wr_legacy)
  );

  assign coef.wr_row.shift = wr_shift;

endmodule
