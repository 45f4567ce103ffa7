// Window buffer and symbol timer. Every derotated sample set is written to a
// 256-sample circular buffer per chain. The timer places each window of the
// packet from the fine boundary and queues it once complete, and one reader
// per FFT pipeline sends the window as a burst for chain 2p and then 2p+1.
// Before T1 all chains are read once to choose the packet's FFT exponent.
module dvr_fft_win
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS = MAX_CHAINS
) (
    input logic clk,
    input logic rst_n,

    // Sample count restarts together with the acquisition counts
    input logic index_clear,

    dvr_sample_if.dst samples,
    dvr_event_if.dst  boundary,
    dvr_pkt_if.unit   pkt,

           dvr_event_if.dst slip_request,
    output logic            slip_valid,
    output logic            slip_insert,
    input  logic            slip_ack,

    input logic            fd_slot_free,
          dvr_event_if.src overrun,
          dvr_event_if.src data_window,

    dvr_burst_if.src bursts[NUM_CHAINS/2]
);

  localparam int NUM_PIPES = NUM_CHAINS / 2;
  localparam int INDEX_W = 16;
  localparam int ADDR_W = 8;
  localparam int BUFFER_DEPTH = 1 << ADDR_W;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH) + 1;

  // Write side. The sample index restarts with the other counts, but the
  // buffer address runs on, so that windows still waiting to be read are not
  // overwritten any sooner than without the restart.
  logic [INDEX_W-1:0] write_index;
  logic [ ADDR_W-1:0] address_offset;
  logic [ ADDR_W-1:0] write_address;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      address_offset <= '0;
    end else if (index_clear) begin
      write_index <= '0;
      address_offset <= write_address + ADDR_W'(samples.valid);
    end else if (samples.valid) begin
      write_index <= write_index + 1'b1;
    end
  end

  assign write_address = write_index[ADDR_W-1:0] + address_offset;

  // Buffer per chain
  logic    [NUM_CHAINS-1:0]             rd_en;
  logic    [NUM_CHAINS-1:0][ADDR_W-1:0] rd_addr;
  sample_t [NUM_CHAINS-1:0]             rd_data;

  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain
    dvr_ram_2p #(
        .WIDTH  ($bits(sample_t)),
        .DEPTH  (BUFFER_DEPTH),
        .OUT_REG(1'b1)
    ) u_buffer (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (samples.valid),
        .wr_addr(write_address),
        .wr_data(samples.data[c]),
        .rd_en  (rd_en[c]),
        .rd_addr(rd_addr[c]),
        .rd_data(rd_data[c])
    );
  end

  // Symbol timer
  logic                     level_start;
  logic                     level_done;
  logic       [  EXP_W-1:0] level_exponent;
  logic                     readers_idle;
  logic                     queue_full;
  logic                     restart_drop;
  logic       [  TAG_W-1:0] restart_drop_tag;
  logic                     push;
  logic       [ ADDR_W-1:0] push_base;
  logic       [ ADDR_W-1:0] push_address;
  burst_tag_t               push_tag;
  logic       [  EXP_W-1:0] push_exponent;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the bound checker
  logic       [INDEX_W-1:0] window_start;
  logic       [        4:0] guard_before;
  logic                     placing;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [        1:0] overrun_reason;

  dvr_fft_win_timer u_timer (
      .clk                (clk),
      .rst_n              (rst_n),
      .index_clear        (index_clear),
      .restart_drop       (restart_drop),
      .restart_drop_tag   (restart_drop_tag),
      .sample_valid       (samples.valid),
      .write_index        (write_index),
      .boundary_valid     (boundary.valid),
      .boundary_tag       (boundary.tag),
      .boundary_index     (boundary.data[INDEX_W-1:0]),
      .param_valid        (pkt.param_valid),
      .param_tag          (pkt.param_tag),
      .param              (pkt.param),
      .flush_valid        (pkt.flush_valid),
      .flush_tag          (pkt.flush_tag),
      .slip_request_valid (slip_request.valid),
      .slip_request_tag   (slip_request.tag),
      .slip_request_insert(slip_request.data[0]),
      .slip_valid         (slip_valid),
      .slip_insert        (slip_insert),
      .slip_ack           (slip_ack),
      .readers_idle       (readers_idle),
      .level_start        (level_start),
      .level_done         (level_done),
      .level_exponent     (level_exponent),
      .queue_full         (queue_full),
      .fd_slot_free       (fd_slot_free),
      .push               (push),
      .push_base          (push_base),
      .push_tag           (push_tag),
      .push_exponent      (push_exponent),
      .overrun_valid      (overrun.valid),
      .overrun_tag        (overrun.tag),
      .overrun_reason     (overrun_reason),
      .window_start       (window_start),
      .guard_before       (guard_before),
      .placing            (placing)
  );

  assign push_address = push_base + address_offset;

  always_comb begin
    overrun.data = '0;
    overrun.data[1:0] = overrun_reason;
  end

  // Data windows queued, counted by packet control
  always_ff @(posedge clk) begin
    if (!rst_n) data_window.valid <= 1'b0;
    else data_window.valid <= push && push_tag.kind == SYM_DATA;
  end

  always_ff @(posedge clk) begin
    data_window.tag <= push_tag.tag;
  end

  assign data_window.data = '0;

  // Level pass over T1, all chains at once
  logic              level_rd_en;
  logic [ADDR_W-1:0] level_base;
  logic [ADDR_W-1:0] level_rd_addr;
  logic              level_busy;

  assign level_base = window_start[ADDR_W-1:0] + address_offset;

  dvr_fft_win_level #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_level (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (level_start),
      .base    (level_base),
      .rd_data (rd_data),
      .rd_en   (level_rd_en),
      .rd_addr (level_rd_addr),
      .done    (level_done),
      .exponent(level_exponent)
  );

  // The timer holds T1 back until the level pass is done, so the readers are
  // idle whenever level_busy is set
  assign level_busy = level_rd_en;

  // Read queue, one read pointer per pipeline
  logic       [     ADDR_W-1:0] queue_base      [QUEUE_DEPTH];
  burst_tag_t                   queue_tag       [QUEUE_DEPTH];
  logic       [      EXP_W-1:0] queue_exponent  [QUEUE_DEPTH];
  logic       [QUEUE_DEPTH-1:0] queue_live;
  logic       [QUEUE_DEPTH-1:0] queue_dead;
  logic       [QUEUE_PTR_W-1:0] queue_write;
  logic       [QUEUE_PTR_W-1:0] queue_read      [  NUM_PIPES];
  logic       [  NUM_PIPES-1:0] pipe_has_window;
  logic       [  NUM_PIPES-1:0] pipe_advance;
  logic       [  NUM_PIPES-1:0] pipe_full;

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_queue_view
    assign pipe_has_window[p] = queue_read[p] != queue_write;
    assign pipe_full[p] = (queue_write - queue_read[p]) == QUEUE_PTR_W'(QUEUE_DEPTH);
  end

  // A flush, or the restart that closes the packet, kills its queued windows
  // in the same cycle, so no reader starts one of them
  for (genvar q = 0; q < QUEUE_DEPTH; q++) begin : g_queue_dead
    assign queue_dead[q] = (pkt.flush_valid && (queue_tag[q].tag == pkt.flush_tag))
                           || (restart_drop && (queue_tag[q].tag == restart_drop_tag));
  end

  assign queue_full   = |pipe_full;
  assign readers_idle = !(|pipe_has_window);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_write <= '0;
      queue_live  <= '0;
      for (int p = 0; p < NUM_PIPES; p++) queue_read[p] <= '0;
    end else begin
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        if (queue_dead[q]) queue_live[q] <= 1'b0;
      end
      if (push) begin
        queue_write <= queue_write + 1'b1;
        queue_live[queue_write[QUEUE_PTR_W-2:0]] <= 1'b1;
      end
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (pipe_advance[p]) queue_read[p] <= queue_read[p] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue_base[queue_write[QUEUE_PTR_W-2:0]] <= push_address;
      queue_tag[queue_write[QUEUE_PTR_W-2:0]] <= push_tag;
      queue_exponent[queue_write[QUEUE_PTR_W-2:0]] <= push_exponent;
    end
  end

  // Readers
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe
    logic [QUEUE_PTR_W-2:0] head;
    logic [            1:0] pipe_rd_en;
    logic [     ADDR_W-1:0] pipe_rd_addr;

    assign head = queue_read[p][QUEUE_PTR_W-2:0];

    dvr_fft_win_reader #(
        .PIPE(p)
    ) u_reader (
        .clk            (clk),
        .rst_n          (rst_n),
        .has_window     (pipe_has_window[p]),
        .window_base    (queue_base[head]),
        .window_tag     (queue_tag[head]),
        .window_exponent(queue_exponent[head]),
        .window_live    (queue_live[head] && !queue_dead[head]),
        .hold           (level_busy),
        .advance        (pipe_advance[p]),
        .rd_en          (pipe_rd_en),
        .rd_addr        (pipe_rd_addr),
        .rd_data        (rd_data[2*p+1:2*p]),
        .burst          (bursts[p])
    );

    for (genvar side = 0; side < 2; side++) begin : g_side
      assign rd_en[2*p+side]   = level_rd_en || pipe_rd_en[side];
      assign rd_addr[2*p+side] = level_rd_en ? level_rd_addr : pipe_rd_addr;
    end
  end

endmodule
