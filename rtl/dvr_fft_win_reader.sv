// Burst reader for one FFT pipeline: chain 2p then chain 2p+1 of every window
module dvr_fft_win_reader
  import dvr_pkg::*;
#(
    parameter  int PIPE   = 0,
    localparam int ADDR_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Window at the head of this pipeline's queue view
    input  logic                    has_window,
    input  logic       [ADDR_W-1:0] window_base,
    input  burst_tag_t              window_tag,
    input  logic       [ EXP_W-1:0] window_exponent,
    input  logic                    window_live,
    input  logic                    hold,
    output logic                    advance,

    // Buffer reads of chains 2p and 2p+1
    output logic    [       1:0] rd_en,
    output logic    [ADDR_W-1:0] rd_addr,
    input  sample_t [       1:0] rd_data,

    dvr_burst_if.src burst
);

  localparam int FIFO_DEPTH = 8;
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int WORD_W = $bits(sample_t) + 1 + $bits(burst_tag_t) + EXP_W;
  localparam int READ_LAT = 2;

  typedef struct packed {
    sample_t          data;
    logic             last;
    burst_tag_t       tag;
    logic [EXP_W-1:0] exponent;
  } word_t;

  logic                  side;
  logic  [BIN_IDX_W-1:0] position;
  logic                  issue;
  logic                  skip;
  logic                  credit;
  logic  [  COUNT_W-1:0] fifo_count;
  logic  [ READ_LAT-1:0] flight_valid;
  logic  [ READ_LAT-1:0] flight_side;
  word_t                 flight_word  [READ_LAT];
  word_t                 fifo_in;
  word_t                 fifo_out;
  /* verilator lint_off UNUSEDSIGNAL */  // credit keeps it high, the checker asserts that
  logic                  fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Issue, one sample per cycle while the output FIFO has room
  assign credit = (fifo_count + COUNT_W'(flight_valid[0]) + COUNT_W'(flight_valid[1]))
                  < COUNT_W'(FIFO_DEPTH);
  assign skip = has_window && !hold && (position == '0) && !window_live;
  assign issue = has_window && !hold && credit && !skip;
  assign advance = skip || (issue && side && (position == '1));

  assign rd_en = {issue && side, issue && !side};
  assign rd_addr = window_base + ADDR_W'(position);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side <= 1'b0;
      position <= '0;
    end else if (skip) begin
      side <= 1'b0;
    end else if (issue) begin
      position <= position + 1'b1;
      if (position == '1) side <= !side;
    end
  end

  // Tags follow the reads through the RAM latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid <= '0;
    end else begin
      flight_valid <= {flight_valid[0], issue};
    end
  end

  always_ff @(posedge clk) begin
    flight_side <= {flight_side[0], side};
    flight_word[0].data <= '0;
    flight_word[0].last <= (position == '1);
    flight_word[0].tag <= window_tag;
    flight_word[0].tag.chain <= CHAIN_W'(2 * PIPE) + CHAIN_W'(side);
    flight_word[0].exponent <= window_exponent;
    flight_word[1] <= flight_word[0];
  end

  always_comb begin
    fifo_in = flight_word[1];
    fifo_in.data = rd_data[flight_side[1]];
  end

  // Output FIFO absorbs FFT stalls
  dvr_fifo #(
      .WIDTH  (WORD_W),
      .DEPTH  (FIFO_DEPTH),
      .USE_RAM(1'b0)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (flight_valid[1]),
      .in_ready (fifo_ready),
      .in_data  (fifo_in),
      .out_valid(burst.valid),
      .out_ready(burst.ready),
      .out_data (fifo_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy comes from count
      .full     (),
      .empty    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count    (fifo_count)
  );

  assign burst.data = fifo_out.data;
  assign burst.last = fifo_out.last;
  assign burst.tag = fifo_out.tag;
  assign burst.exponent = fifo_out.exponent;

endmodule
