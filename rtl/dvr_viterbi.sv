// Viterbi decoder for one stream, 64 states at one trellis step per cycle,
// with wrapping path metrics and register-exchange survivors. From step D of
// a block on, a pipelined best-state search gives one bit per step, and the
// block's last step hands the remaining D + 1 bits of state 0 to a flush
// register. Output space is reserved before a step is accepted, so ready to
// the input drops only under output backpressure.
module dvr_viterbi
  import dvr_pkg::*;
#(
    parameter int TRACEBACK_DEPTH = 96,
    parameter int OUT_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    dvr_trellis_if.dst trellis,
    dvr_bits_if.src    bits
);

  localparam int METRIC_W = 10;
  localparam int PATH_LENGTH = TRACEBACK_DEPTH - TAIL_BITS + 1;
  localparam int SEARCH_STAGES = 3;
  localparam int FLUSH_BITS = TRACEBACK_DEPTH + 1;
  localparam int FLUSH_W = $clog2(FLUSH_BITS + 1);
  localparam int INDEX_W = $clog2(TRACEBACK_DEPTH + 1);
  localparam int CREDIT_W = $clog2(OUT_DEPTH + FLUSH_BITS + 1);
  localparam int OUT_W = TAG_W + 2;

  // Flush may overlap the next block's first search results only by the
  // bits it can still write before they come out of the search pipeline.
  localparam int FLUSH_OVERLAP = SEARCH_STAGES + 1;

  typedef enum logic [1:0] {
    FLUSH_IDLE,
    FLUSH_LOAD,
    FLUSH_WAIT,
    FLUSH_RUN
  } flush_state_e;

  logic                                               accept;
  logic         [       INDEX_W-1:0]                  step_count;
  logic         [       INDEX_W-1:0]                  step_index;
  logic                                               producing;
  logic                                               produce_ok;
  logic                                               low_only;
  logic         [TRELLIS_STATES-1:0]                  decision;
  logic         [TRELLIS_STATES-1:0][   METRIC_W-1:0] metric;
  logic         [TRELLIS_STATES-1:0][PATH_LENGTH-1:0] path;
  logic         [TRELLIS_STATES-1:0]                  oldest;
  logic                                               search_valid;
  logic         [         TAG_W-1:0]                  search_tag;
  logic                                               result_valid;
  logic         [         TAG_W-1:0]                  result_tag;
  logic                                               result_bit;
  flush_state_e                                       flush_state;
  logic         [       FLUSH_W-1:0]                  flush_size;
  logic         [       FLUSH_W-1:0]                  flush_remaining;
  logic         [         TAG_W-1:0]                  flush_tag;
  logic         [    FLUSH_BITS-1:0]                  flush_bits;
  logic                                               flush_wait_done;
  logic         [               1:0]                  flush_wait_count;
  logic                                               flush_write;
  logic         [      CREDIT_W-1:0]                  credit_used;
  logic                                               fifo_wr_valid;
  logic                                               fifo_wr_ready;
  logic         [         OUT_W-1:0]                  fifo_wr_data;
  logic         [         OUT_W-1:0]                  fifo_rd_data;

  // Step position in the block
  assign step_index = trellis.first ? '0 : step_count;
  assign producing  = (step_index == INDEX_W'(TRACEBACK_DEPTH)) && !trellis.last;
  assign low_only   = step_index < INDEX_W'(TAIL_BITS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_count <= '0;
    end else if (accept) begin
      if (step_index != INDEX_W'(TRACEBACK_DEPTH)) step_count <= step_index + 1'b1;
      else step_count <= step_index;
    end
  end

  // Input gate
  assign produce_ok = (credit_used < CREDIT_W'(OUT_DEPTH)) &&
      ((flush_state == FLUSH_IDLE) ||
       ((flush_state == FLUSH_RUN) && (flush_remaining <= FLUSH_W'(FLUSH_OVERLAP))));

  always_comb begin
    if (trellis.last) trellis.ready = (flush_state == FLUSH_IDLE);
    else if (producing) trellis.ready = produce_ok;
    else trellis.ready = 1'b1;
  end

  assign accept = trellis.valid && trellis.ready;

  // Metrics and survivors
  dvr_viterbi_pm #(
      .METRIC_W(METRIC_W)
  ) u_pm (
      .clk     (clk),
      .step    (accept),
      .first   (trellis.first),
      .low_only(low_only),
      .llr     (trellis.llr),
      .decision(decision),
      .metric  (metric)
  );

  dvr_viterbi_survivor #(
      .LENGTH(PATH_LENGTH)
  ) u_survivor (
      .clk     (clk),
      .step    (accept),
      .decision(decision),
      .path    (path)
  );

  // Best-state search
  for (genvar s = 0; s < TRELLIS_STATES; s++) begin : g_oldest
    assign oldest[s] = path[s][PATH_LENGTH-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) search_valid <= 1'b0;
    else search_valid <= accept && producing;
  end

  always_ff @(posedge clk) begin
    if (accept) search_tag <= trellis.tag;
  end

  dvr_viterbi_best #(
      .METRIC_W(METRIC_W)
  ) u_best (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (search_valid),
      .in_tag   (search_tag),
      .metric   (metric),
      .oldest   (oldest),
      .out_valid(result_valid),
      .out_tag  (result_tag),
      .out_bit  (result_bit)
  );

  // Final traceback from state 0
  assign flush_wait_done = (flush_wait_count == 2'(SEARCH_STAGES - 2));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_state <= FLUSH_IDLE;
      flush_remaining <= '0;
      flush_wait_count <= '0;
    end else begin
      case (flush_state)
        FLUSH_IDLE: begin
          if (accept && trellis.last) flush_state <= FLUSH_LOAD;
        end
        FLUSH_LOAD: begin
          flush_state <= FLUSH_WAIT;
          flush_remaining <= flush_size;
          flush_wait_count <= '0;
        end
        FLUSH_WAIT: begin
          flush_wait_count <= flush_wait_count + 1'b1;
          if (flush_wait_done) flush_state <= FLUSH_RUN;
        end
        FLUSH_RUN: begin
          if (flush_write) begin
            flush_remaining <= flush_remaining - 1'b1;
            if (flush_remaining == FLUSH_W'(1)) flush_state <= FLUSH_IDLE;
          end
        end
        default: flush_state <= FLUSH_IDLE;
      endcase
    end
  end

  // State 0 holds the tail, so its six newest bits are zero
  always_ff @(posedge clk) begin
    if (accept && trellis.last) begin
      flush_size <= FLUSH_W'(step_index) + 1'b1;
      flush_tag  <= trellis.tag;
    end
    if (flush_state == FLUSH_LOAD) flush_bits <= {path[0], TAIL_BITS'(0)};
  end

  assign flush_write = (flush_state == FLUSH_RUN) && !result_valid && fifo_wr_ready;

  // Output space, counted from acceptance to delivery
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_used <= '0;
    end else begin
      credit_used <= credit_used
          + CREDIT_W'(accept && producing)
          + ((accept && trellis.last) ? CREDIT_W'(step_index) + 1'b1 : '0)
          - CREDIT_W'(bits.valid && bits.ready);
    end
  end

  // Output queue
  always_comb begin
    if (result_valid) begin
      fifo_wr_data = {result_tag, 1'b0, result_bit};
    end else begin
      fifo_wr_data = {flush_tag, flush_remaining == FLUSH_W'(1), flush_bits[flush_remaining-1'b1]};
    end
  end

  assign fifo_wr_valid = result_valid || flush_write;

  dvr_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (fifo_wr_valid),
      .in_ready (fifo_wr_ready),
      .in_data  (fifo_wr_data),
      .out_valid(bits.valid),
      .out_ready(bits.ready),
      .out_data (fifo_rd_data),
      /* verilator lint_off PINCONNECTEMPTY */  // space is tracked by credit_used
      .full     (),
      .empty    (),
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign bits.tag  = fifo_rd_data[OUT_W-1-:TAG_W];
  assign bits.last = fifo_rd_data[1];
  assign bits.data = fifo_rd_data[0];

endmodule
