// Bound checkers for dvr_fft_win and its burst readers
module dvr_fft_win_chk
  import dvr_pkg::*;
#(
    parameter  int NUM_CHAINS  = MAX_CHAINS,
    localparam int NUM_PIPES   = NUM_CHAINS / 2,
    localparam int QUEUE_DEPTH = 4,
    localparam int PTR_W       = 3
) (
    input logic clk,
    input logic rst_n,

    input logic        index_clear,
    input logic        sample_valid,
    input logic [15:0] write_index,
    input logic [ 7:0] write_address,
    input logic [ 7:0] push_address,
    input logic        boundary_valid,
    input logic [15:0] boundary_index,

    input logic                 push,
    input logic [          4:0] guard_before,
    input logic [         15:0] window_start,
    input logic                 placing,
    input logic                 queue_full,
    input logic [    PTR_W-1:0] queue_write,
    input logic [    PTR_W-1:0] queue_read     [NUM_PIPES],
    input logic [NUM_PIPES-1:0] pipe_advance,
    input logic                 level_busy,
    input logic [NUM_PIPES-1:0] pipe_has_window,

    input logic slip_request_valid,
    input logic slip_valid,
    input logic slip_insert,
    input logic slip_ack,
    input logic [EXP_W-1:0] push_exponent
);

  localparam int BUFFER_DEPTH = 256;
  // Largest boundary age in normal mode, from the last search position
  // (coarse + 194) and the 12 cycles to the boundary event
  localparam int BOUNDARY_AGE_MAX = 196;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Window starts counted in writes since reset. This count runs on across a
  // restart of the sample index, and so must the buffer address.
  logic [15:0] written;
  logic [15:0] push_start;
  logic [15:0] shadow_start[QUEUE_DEPTH];

  always_ff @(posedge clk) begin
    if (!rst_n) written <= '0;
    else if (sample_valid) written <= written + 1'b1;
  end

  assign push_start = written - (write_index - window_start);

  always_ff @(posedge clk) begin
    if (push) shadow_start[queue_write[PTR_W-2:0]] <= push_start;
  end

  address_runs_on :
  assert property (sample_valid |-> write_address == written[7:0]);

  push_address_matches :
  assert property (push |-> push_address == push_start[7:0]);

  // A write of count n replaces n - 256, which must be older than every
  // window still waiting to be read or still being placed
  logic overwrite_ok;
  logic [15:0] age;

  always_comb begin
    overwrite_ok = 1'b1;
    age = '0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (queue_read[p] != queue_write) begin
        age = written - shadow_start[queue_read[p][PTR_W-2:0]];
        if (!age[15] && age >= 16'(BUFFER_DEPTH)) overwrite_ok = 1'b0;
      end
    end
    if (placing) begin
      age = write_index - window_start;
      if (!age[15] && age >= 16'(BUFFER_DEPTH)) overwrite_ok = 1'b0;
    end
  end

  no_pending_overwrite :
  assert property (sample_valid |-> overwrite_ok);

  boundary_in_buffer :
  assert property (boundary_valid |-> (16'(write_index - boundary_index) <= 16'(BOUNDARY_AGE_MAX)));

  // Queue bookkeeping
  push_not_full :
  assert property (push |-> !queue_full);

  no_push_in_restart :
  assert property (index_clear |-> !push);

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe
    advance_has_window :
    assert property (pipe_advance[p] |-> pipe_has_window[p]);
  end

  level_alone :
  assert property (level_busy |-> pipe_has_window == '0);

  exponent_range :
  assert property (push |-> push_exponent <= EXP_W'(7));

  // Slips land inside the guard before the next window. The set taken is
  // write_index, or one later when a set is arriving in this cycle.
  logic [15:0] slip_index;
  logic [15:0] after_guard_start;
  logic [15:0] before_window;

  assign slip_index = write_index + 16'(sample_valid);
  assign after_guard_start = slip_index - (window_start - 16'(guard_before));
  assign before_window = window_start - slip_index;

  slip_in_guard :
  assert property (slip_valid && slip_ack |->
                   guard_before != '0 && !after_guard_start[15]
                   && after_guard_start < 16'(guard_before)
                   && !before_window[15] && before_window >= 16'(slip_insert ? 2 : 1));

  // A raised request holds until its acknowledge, through a flush too. Only a
  // restart of the sample count withdraws it.
  slip_stable :
  assert property (disable iff (!rst_n || index_clear)
                   slip_valid && !slip_ack |=> slip_valid && $stable(slip_insert));

  slip_one_at_a_time :
  assert property (slip_request_valid |-> !slip_valid);

endmodule

module dvr_fft_win_reader_chk
  import dvr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   fifo_push,
    input logic                   fifo_ready,
    input logic                   valid,
    input logic                   ready,
    input sample_t                data,
    input logic                   last,
    input burst_tag_t             tag,
    input logic       [EXP_W-1:0] exponent
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [BIN_IDX_W-1:0] position;
  burst_tag_t first_tag;
  logic [EXP_W-1:0] first_exponent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position <= '0;
    end else if (valid && ready) begin
      position <= position + 1'b1;
      if (position == '0) begin
        first_tag <= tag;
        first_exponent <= exponent;
      end
    end
  end

  fifo_never_full :
  assert property (fifo_push |-> fifo_ready);

  last_on_64th :
  assert property (valid && ready |-> last == (position == '1));

  tag_constant :
  assert property (valid && ready && position != '0 |-> tag == first_tag
                   && exponent == first_exponent);

  hold_while_stalled :
  assert property (valid && !ready |=> valid && $stable(
      data
  ) && $stable(
      last
  ) && $stable(
      tag
  ) && $stable(
      exponent
  ));

endmodule

bind dvr_fft_win dvr_fft_win_chk #(
    .NUM_CHAINS(NUM_CHAINS)
) u_fft_win_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .index_clear       (index_clear),
    .sample_valid      (samples.valid),
    .write_index       (write_index),
    .write_address     (write_address),
    .push_address      (push_address),
    .boundary_valid    (boundary.valid),
    .boundary_index    (boundary.data[15:0]),
    .push              (push),
    .guard_before      (guard_before),
    .window_start      (window_start),
    .placing           (placing),
    .queue_full        (queue_full),
    .queue_write       (queue_write),
    .queue_read        (queue_read),
    .pipe_advance      (pipe_advance),
    .level_busy        (level_busy),
    .pipe_has_window   (pipe_has_window),
    .slip_request_valid(slip_request.valid),
    .slip_valid        (slip_valid),
    .slip_insert       (slip_insert),
    .slip_ack          (slip_ack),
    .push_exponent     (push_exponent)
);

bind dvr_fft_win_reader dvr_fft_win_reader_chk u_reader_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .fifo_push (flight_valid[1]),
    .fifo_ready(fifo_ready),
    .valid     (burst.valid),
    .ready     (burst.ready),
    .data      (burst.data),
    .last      (burst.last),
    .tag       (burst.tag),
    .exponent  (burst.exponent)
);
