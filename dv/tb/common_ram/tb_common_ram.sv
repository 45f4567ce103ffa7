// Random traffic on both RAM wrappers against a shadow array
module tb_common_ram #(
    parameter int WIDTH = 24,
    parameter int DEPTH = 256,
    parameter bit OUT_REG = 1'b0,
    parameter int NUM_CYCLES = 40000
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int LATENCY = OUT_REG ? 2 : 1;
  localparam int WATCHDOG = NUM_CYCLES + 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Two-port DUT
  logic              wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [ WIDTH-1:0] wr_data = '0;
  logic              rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  logic [ WIDTH-1:0] rd_data;

  dvr_ram_2p #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .OUT_REG(OUT_REG)
  ) u_ram_2p (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Single-port DUT
  logic              en = 1'b0;
  logic              we = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [ WIDTH-1:0] wdata = '0;
  logic [ WIDTH-1:0] rdata;

  dvr_ram_1p #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .OUT_REG(OUT_REG)
  ) u_ram_1p (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // Shadow arrays and pending read results
  logic [WIDTH-1:0] model_2p[DEPTH];
  logic [WIDTH-1:0] model_1p[DEPTH];
  bit written_2p[DEPTH];
  bit written_1p[DEPTH];

  typedef struct {
    bit issued;
    bit known;
    logic [WIDTH-1:0] data;
  } read_t;

  read_t pipe_2p[LATENCY];
  read_t pipe_1p[LATENCY];
  read_t last_2p;
  read_t last_1p;

  int cycle = 0;
  int checks_2p = 0;
  int checks_1p = 0;
  int collisions = 0;
  int checks_reset = 0;
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  function automatic logic [ADDR_W-1:0] pick_addr(int window);
    // Small windows force frequent collisions between the two ports
    if (window > 0) begin
      return ADDR_W'($urandom_range(DEPTH - 1 < window ? DEPTH - 1 : window - 1));
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  task automatic fail(string what);
    errors++;
    $display("TEST FAILED: %s at cycle %0d", what, cycle);
    $fatal(1);
  endtask

  // Read data of both wrappers against one expected word
  task automatic expect_read(logic [WIDTH-1:0] word, string when);
    if (rd_data !== word) fail($sformatf("2-port read %h %s, expected %h", rd_data, when, word));
    if (rdata !== word) fail($sformatf("1-port read %h %s, expected %h", rdata, when, word));
    checks_reset++;
  endtask

  task automatic idle();
    wr_en = 1'b0;
    rd_en = 1'b0;
    en = 1'b0;
    we = 1'b0;
  endtask

  task automatic write_both(int where, logic [WIDTH-1:0] word);
    idle();
    wr_en = 1'b1;
    wr_addr = ADDR_W'(where);
    wr_data = word;
    en = 1'b1;
    we = 1'b1;
    addr = ADDR_W'(where);
    wdata = word;
  endtask

  task automatic read_both(int where);
    idle();
    rd_en = 1'b1;
    rd_addr = ADDR_W'(where);
    en = 1'b1;
    addr = ADDR_W'(where);
  endtask

  // Resets between reads. The arrays keep their words. With OUT_REG a read
  // issued in reset never reaches the read data, without it the read goes
  // through as at any other time.
  task automatic reset_phase();
    logic [WIDTH-1:0] word_a;
    logic [WIDTH-1:0] word_b;
    word_a = WIDTH'({$urandom, $urandom});
    word_b = ~word_a;

    @(negedge clk);
    write_both(0, word_a);
    @(negedge clk);
    write_both(1, word_b);
    @(negedge clk);
    read_both(0);
    @(negedge clk);
    idle();
    repeat (LATENCY) @(negedge clk);
    expect_read(word_a, "before the reset");

    // Reads of B in every reset cycle
    rst_n = 1'b0;
    read_both(1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle();
    repeat (4) begin
      expect_read(OUT_REG ? word_a : word_b, "after reads in reset");
      @(negedge clk);
    end

    // Reset without traffic, then a read of A in the first cycle after it
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    read_both(0);
    for (int k = 0; k < LATENCY; k++) begin
      @(negedge clk);
      idle();
      if (k < LATENCY - 1) expect_read(OUT_REG ? word_a : word_b, "while the first read is on");
    end
    expect_read(word_a, "from the first read after the reset");
    @(negedge clk);
    expect_read(word_a, "held after the first read");
  endtask

  initial begin
    int window;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (written_2p[i]) begin
      written_2p[i] = 0;
      written_1p[i] = 0;
    end
    foreach (pipe_2p[i]) begin
      pipe_2p[i] = '{issued: 0, known: 0, data: '0};
      pipe_1p[i] = '{issued: 0, known: 0, data: '0};
    end
    last_2p = '{issued: 0, known: 0, data: '0};
    last_1p = '{issued: 0, known: 0, data: '0};

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < NUM_CYCLES; n++) begin
      @(negedge clk);

      // Results of earlier reads, and hold between reads
      if (pipe_2p[LATENCY-1].issued) last_2p = pipe_2p[LATENCY-1];
      if (pipe_1p[LATENCY-1].issued) last_1p = pipe_1p[LATENCY-1];
      if (last_2p.issued && last_2p.known) begin
        checks_2p++;
        if (rd_data !== last_2p.data) begin
          fail($sformatf("2-port read %h, expected %h", rd_data, last_2p.data));
        end
      end
      if (last_1p.issued && last_1p.known) begin
        checks_1p++;
        if (rdata !== last_1p.data) begin
          fail($sformatf("1-port read %h, expected %h", rdata, last_1p.data));
        end
      end
      for (int i = LATENCY - 1; i > 0; i--) begin
        pipe_2p[i] = pipe_2p[i-1];
        pipe_1p[i] = pipe_1p[i-1];
      end

      // New traffic, in phases of narrow and wide address windows
      window = ((n / 2000) % 3 == 0) ? 4 : ((n / 2000) % 3 == 1) ? 32 : 0;

      wr_en = ($urandom_range(99) < 60);
      wr_addr = pick_addr(window);
      wr_data = WIDTH'({$urandom, $urandom});
      rd_en = ($urandom_range(99) < 60);
      rd_addr = ($urandom_range(3) == 0) ? wr_addr : pick_addr(window);
      pipe_2p[0] = '{issued: rd_en, known: written_2p[rd_addr], data: model_2p[rd_addr]};
      if (wr_en && rd_en && wr_addr == rd_addr) collisions++;
      if (wr_en) begin
        model_2p[wr_addr]   = wr_data;
        written_2p[wr_addr] = 1;
      end

      en = ($urandom_range(99) < 80);
      we = ($urandom_range(99) < 50);
      addr = pick_addr(window);
      wdata = WIDTH'({$urandom, $urandom});
      pipe_1p[0] = '{issued: en && !we, known: written_1p[addr], data: model_1p[addr]};
      if (en && we) begin
        model_1p[addr]   = wdata;
        written_1p[addr] = 1;
      end
    end

    reset_phase();

    $display("2-port checks %0d (%0d same-address cycles), 1-port checks %0d, %0d around resets",
             checks_2p, collisions, checks_1p, checks_reset);
    if (errors != 0 || checks_2p < NUM_CYCLES / 4 || checks_1p < NUM_CYCLES / 4 || collisions < 100
        || checks_reset != 6 + LATENCY) begin
      $display("TEST FAILED: too few checks or errors");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
