// Synchronous FIFO with valid/ready on both sides and registered outputs.
// Words are kept in a flop array or in dvr_ram_2p (USE_RAM) and read ahead
// into a short output queue, so out_data always comes straight from a
// register. A word pushed while the store is empty skips it and goes to the
// queue, so it appears on the next cycle.
module dvr_fifo #(
    parameter  int WIDTH   = 16,
    parameter  int DEPTH   = 8,
    parameter  bit USE_RAM = (WIDTH * DEPTH > 1024),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic               full,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  localparam int READ_LAT = USE_RAM ? 2 : 1;
  localparam int QUEUE_DEPTH = READ_LAT + 1;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  logic                   push;
  logic                   pop;
  logic                   bypass;
  logic                   store_write;
  logic                   read_issue;
  logic                   arrive;
  logic [      WIDTH-1:0] store_read_data;

  logic [      PTR_W-1:0] wr_ptr;
  logic [      PTR_W-1:0] rd_ptr;
  logic [    COUNT_W-1:0] store_count;
  logic [    COUNT_W-1:0] count_next;
  logic [   READ_LAT-1:0] in_flight;
  logic [    QUEUE_W-1:0] queue_count;
  logic [    QUEUE_W-1:0] queue_kept;
  logic [    QUEUE_W-1:0] queue_count_next;
  logic [QUEUE_DEPTH-1:0] filled;
  logic [QUEUE_DEPTH-1:0] filled_next;
  logic [      WIDTH-1:0] queue            [QUEUE_DEPTH];
  logic [      WIDTH-1:0] queue_next       [QUEUE_DEPTH];

  // Handshakes
  assign in_ready = !full;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign out_data = queue[0];

  // Queue slots are taken when a read is issued and filled when its data
  // arrives, so a pushed word can enter right behind reads still in flight.
  assign queue_kept = queue_count - QUEUE_W'(pop);
  assign bypass = push && (store_count == '0) && (queue_kept < QUEUE_W'(QUEUE_DEPTH));
  assign store_write = push && !bypass;
  assign read_issue = (store_count != '0) && (queue_kept < QUEUE_W'(QUEUE_DEPTH));
  assign arrive = in_flight[READ_LAT-1];
  assign queue_count_next = queue_kept + QUEUE_W'(bypass || read_issue);
  assign count_next = count + COUNT_W'(push) - COUNT_W'(pop);

  // Pointers and counts
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      store_count <= '0;
      in_flight <= '0;
      queue_count <= '0;
      filled <= '0;
      count <= '0;
      full <= 1'b0;
      empty <= 1'b1;
      out_valid <= 1'b0;
    end else begin
      if (store_write) begin
        wr_ptr <= (wr_ptr == LAST_PTR) ? '0 : wr_ptr + 1'b1;
      end
      if (read_issue) begin
        rd_ptr <= (rd_ptr == LAST_PTR) ? '0 : rd_ptr + 1'b1;
      end
      store_count <= store_count + COUNT_W'(store_write) - COUNT_W'(read_issue);
      in_flight <= READ_LAT'({in_flight, read_issue});
      queue_count <= queue_count_next;
      filled <= filled_next;
      count <= count_next;
      full <= (count_next == COUNT_W'(DEPTH));
      empty <= (count_next == '0);
      out_valid <= filled_next[0];
    end
  end

  // Output queue, entry 0 drives out_data
  always_comb begin
    logic placed;

    queue_next  = queue;
    filled_next = filled;
    if (pop) begin
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) begin
        queue_next[i]  = queue[i+1];
        filled_next[i] = filled[i+1];
      end
      filled_next[QUEUE_DEPTH-1] = 1'b0;
    end

    // Read data fills the oldest open slot
    placed = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (arrive && !placed && !filled_next[i] && (QUEUE_W'(i) < queue_kept)) begin
        queue_next[i] = store_read_data;
        filled_next[i] = 1'b1;
        placed = 1'b1;
      end
    end

    // Bypass word goes to the tail
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (bypass && (queue_kept == QUEUE_W'(i))) begin
        queue_next[i]  = in_data;
        filled_next[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    queue <= queue_next;
  end

  // Store
  if (USE_RAM) begin : g_ram
    dvr_ram_2p #(
        .WIDTH  (WIDTH),
        .DEPTH  (DEPTH),
        .OUT_REG(1'b1)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (store_write),
        .wr_addr(wr_ptr),
        .wr_data(in_data),
        .rd_en  (read_issue),
        .rd_addr(rd_ptr),
        .rd_data(store_read_data)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (store_write) begin
        mem[wr_ptr] <= in_data;
      end
      if (read_issue) begin
        store_read_data <= mem[rd_ptr];
      end
    end
  end

endmodule
