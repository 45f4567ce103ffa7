// Sorted QR of every subcarrier on one shared datapath. The steps of
// successive subcarriers take turns on one 1/sqrt, one pivot scaler and the
// product lanes, each (step, operation) in a fixed phase of the 2 x N_ss
// frame given by dvr_mimo_prep_plan_pkg. Columns live in the store banks
// between steps, finished steps wait in the row store, and the rows of a
// subcarrier leave on N_ss consecutive cycles in QR order. The stages are
// modules of their own on the dvr_mimo_prep_qr_if buses, and this one keeps
// the pass configuration and places every subcarrier in the stores.
module dvr_mimo_prep_qr
  import dvr_pkg::*;
  import dvr_mimo_prep_pkg::*;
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

  localparam int LANES = NUM_STREAMS > 2 ? 2 : 1;
  localparam int BANKS = NUM_STREAMS > 2 ? 2 : 1;
  localparam int DEPTH = 16 * NUM_STREAMS;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int ID_W = NUM_STREAMS > 1 ? $clog2(NUM_STREAMS) : 1;
  localparam int SEQ_W = 3;
  localparam int AGE_LEN = 24;

  dvr_mimo_prep_qr_if #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS),
      .LANES      (LANES),
      .BANKS      (BANKS),
      .DEPTH      (DEPTH),
      .ADDR_W     (ADDR_W),
      .ID_W       (ID_W),
      .SEQ_W      (SEQ_W),
      .AGE_LEN    (AGE_LEN)
  ) qr ();

  // Frame of 2 x N_ss cycles
  assign qr.frame = 5'(2 * (int'(qr.nss_m1) + 1));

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
      qr.nss_m1 <= '0;
      qr.beamformed <= 1'b0;
      qr.start_first <= 1'b0;
    end else begin
      qr.start_first <= in_valid && in_word.final_word;
      if (in_valid && in_word.first) begin
        cur_base <= in_base;
        cur_seq <= in_seq;
        qr.nss_m1 <= in_word.side.nss_m1;
        qr.beamformed <= in_word.side.beamformed;
        alloc_base <= in_base + ADDR_W'(in_word.side.nss_m1) + 1'b1;
      end
    end
  end

  assign qr.in_base = in_base;
  assign qr.in_seq  = in_seq;

  // Step lists, starts, 1/sqrt and reads
  dvr_mimo_prep_qr_step u_step (
      .clk(clk),
      .rst_n(rst_n),
      .in_link(in_link),
      .qr(qr)
  );

  // Column store
  dvr_mimo_prep_qr_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .in_link(in_link),
      .qr(qr)
  );

  // Pivot scaling, projections and updates
  dvr_mimo_prep_qr_lanes u_lanes (
      .clk(clk),
      .rst_n(rst_n),
      .qr(qr)
  );

  // Row words and output
  dvr_mimo_prep_qr_rows u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .qr(qr),
      .out_link(out_link),
      .done(done)
  );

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
      chk_q_seq[k] = qr.q_info[k].seq;
      chk_age[k]   = qr.age[k];
    end
    for (int b = 0; b < BANKS; b++) begin
      chk_rd_addr[b]  = qr.rd_addr[b];
      chk_x0_valid[b] = qr.x0_tag[b].valid;
      chk_x0_step[b]  = qr.x0_tag[b].step;
      chk_x0_seq[b]   = qr.x0_tag[b].seq;
    end
  end

endmodule
