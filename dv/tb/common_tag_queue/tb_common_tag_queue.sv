// Random push, pop and flush against a scoreboard queue with dead flags
module tb_common_tag_queue
  import dvr_pkg::*;
#(
    parameter int WIDTH = 8,
    parameter int DEPTH = 8,
    parameter int NUM_CYCLES = 50000
);

  localparam int WATCHDOG = NUM_CYCLES + 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic             push = 1'b0;
  logic [TAG_W-1:0] push_tag = '0;
  logic [WIDTH-1:0] push_data = '0;
  logic             pop = 1'b0;
  logic             flush_valid = 1'b0;
  logic [TAG_W-1:0] flush_tag = '0;
  logic             empty;
  logic             full;
  logic [TAG_W-1:0] head_tag;
  logic [WIDTH-1:0] head_data;
  logic             head_dead;

  dvr_tag_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_tag   (push_tag),
      .push_data  (push_data),
      .pop        (pop),
      .flush_valid(flush_valid),
      .flush_tag  (flush_tag),
      .empty      (empty),
      .full       (full),
      .head_tag   (head_tag),
      .head_data  (head_data),
      .head_dead  (head_dead)
  );

  typedef struct {
    logic [TAG_W-1:0] tag;
    logic [WIDTH-1:0] data;
    logic             dead;
  } entry_t;

  entry_t expected[$];
  int cycle = 0;
  int pushes = 0;
  int live_pops = 0;
  int dead_pops = 0;
  int flushes = 0;
  int born_dead = 0;
  int full_cycles = 0;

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

  // Outputs against the scoreboard, then the scoreboard steps like the queue
  always @(posedge clk) begin
    if (rst_n) begin
      if (empty != (expected.size() == 0)) fail("empty flag");
      if (full != (expected.size() == DEPTH)) fail("full flag");
      if (expected.size() != 0) begin
        if (head_tag != expected[0].tag) fail("head tag");
        if (head_data != expected[0].data) fail("head data");
        if (head_dead != expected[0].dead) fail("head dead flag");
      end
      if (full) full_cycles++;

      if (flush_valid) begin
        flushes++;
        foreach (expected[e]) if (expected[e].tag == flush_tag) expected[e].dead = 1'b1;
      end
      if (pop) begin
        if (expected[0].dead) dead_pops++;
        else live_pops++;
        void'(expected.pop_front());
      end
      if (push) begin
        pushes++;
        if (flush_valid && flush_tag == push_tag) born_dead++;
        expected.push_back('{tag: push_tag, data: push_data,
                           dead: flush_valid && flush_tag == push_tag});
      end
    end
  end

  initial begin
    int push_pct;
    int pop_pct;
    int flush_pct;
    int seed;
    int size;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < NUM_CYCLES; n++) begin
      @(negedge clk);

      // New rates every 500 cycles, so the queue runs full and empty in turn
      if (n % 500 == 0) begin
        push_pct  = $urandom_range(10, 90);
        pop_pct   = $urandom_range(10, 90);
        flush_pct = $urandom_range(0, 8);
      end

      // Users pop a dead head at once and never push into a full queue
      size = expected.size();
      pop = size != 0 && (expected[0].dead || $urandom_range(99) < pop_pct);
      push = size < DEPTH && $urandom_range(99) < push_pct;
      push_tag = TAG_W'($urandom);
      push_data = WIDTH'({$urandom, $urandom});
      flush_valid = $urandom_range(99) < flush_pct;
      flush_tag = TAG_W'($urandom);
    end

    @(negedge clk);
    push = 1'b0;
    pop = 1'b0;
    flush_valid = 1'b0;
    @(negedge clk);

    $display(
        "pushes %0d, live pops %0d, dead pops %0d, born dead %0d, flushes %0d, full cycles %0d",
        pushes, live_pops, dead_pops, born_dead, flushes, full_cycles);
    if (live_pops == 0 || dead_pops == 0 || born_dead == 0 || flushes == 0 || full_cycles == 0)
      fail("a case was never reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
