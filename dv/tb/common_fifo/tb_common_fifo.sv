// Random push and pop with stalls, flushes and a scoreboard queue
module tb_common_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter bit USE_RAM = 1'b0,
    parameter int NUM_CYCLES = 50000
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int WATCHDOG = NUM_CYCLES + 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic               flush = 1'b0;
  logic               in_valid = 1'b0;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data = '0;
  logic               out_valid;
  logic               out_ready = 1'b0;
  logic [  WIDTH-1:0] out_data;
  logic               full;
  logic               empty;
  logic [COUNT_W-1:0] count;

  dvr_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .USE_RAM(USE_RAM)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .full     (full),
      .empty    (empty),
      .count    (count)
  );

  logic [WIDTH-1:0] expected[$];
  int cycle = 0;
  int pushes = 0;
  int pops = 0;
  int flushes = 0;
  int full_cycles = 0;
  int empty_cycles = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  task automatic fail(string what);
    $display("TEST FAILED: %s at cycle %0d", what, cycle);
    $fatal(1);
  endtask

  initial begin
    int push_pct;
    int pop_pct;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < NUM_CYCLES; n++) begin
      @(negedge clk);

      // Flags against the scoreboard
      if (count !== COUNT_W'(expected.size())) begin
        fail($sformatf("count %0d, expected %0d", count, expected.size()));
      end
      if (full !== (expected.size() == DEPTH)) fail("full flag");
      if (empty !== (expected.size() == 0)) fail("empty flag");
      if (in_ready !== !full) fail("in_ready");
      // Read-ahead keeps out_valid up whenever a word is held
      if (out_valid !== (expected.size() != 0)) fail("out_valid");
      if (full) full_cycles++;
      if (empty) empty_cycles++;

      // Phases: fill, drain, balanced
      case ((n / 700) % 4)
        0: begin
          push_pct = 90;
          pop_pct  = 20;
        end
        1: begin
          push_pct = 20;
          pop_pct  = 90;
        end
        2: begin
          push_pct = 100;
          pop_pct  = 100;
        end
        default: begin
          push_pct = 50;
          pop_pct  = 50;
        end
      endcase

      in_valid = ($urandom_range(99) < push_pct);
      in_data = WIDTH'({$urandom, $urandom});
      out_ready = ($urandom_range(99) < pop_pct);
      flush = ($urandom_range(999) < 3);

      // Pop side
      if (out_valid && out_ready) begin
        if (expected.size() == 0) fail("pop from an empty scoreboard");
        if (out_data !== expected[0]) begin
          fail($sformatf("data %h, expected %h", out_data, expected[0]));
        end
        void'(expected.pop_front());
        pops++;
      end

      // Push side
      if (in_valid && in_ready && !flush) begin
        expected.push_back(in_data);
        pushes++;
      end

      if (flush) begin
        expected.delete();
        flushes++;
      end
    end

    $display("pushes %0d, pops %0d, flushes %0d, full %0d, empty %0d cycles", pushes, pops,
             flushes, full_cycles, empty_cycles);
    if (pops < NUM_CYCLES / 4 || full_cycles < 100 || empty_cycles < 100 || flushes < 10) begin
      fail("stimulus did not reach full, empty and flush often enough");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
