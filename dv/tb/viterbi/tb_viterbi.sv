// Viterbi testbench: model-encoded blocks back to back, compared bit for bit
module tb_viterbi;
  import dvr_pkg::*;

  parameter int TRACEBACK_DEPTH = 96;

  localparam int LATENCY_LIMIT = 150;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  dvr_trellis_if trellis ();
  dvr_bits_if bits ();

  dvr_viterbi #(
      .TRACEBACK_DEPTH(TRACEBACK_DEPTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .trellis(trellis),
      .bits   (bits)
  );

  typedef struct {
    int llr_a;
    int llr_b;
    int first;
    int last;
    int tag;
  } step_t;

  typedef struct {
    int value;
    int last;
    int tag;
  } bit_t;

  step_t steps[$];
  bit_t expected[$];
  int in_gap_permille;
  int out_stall_permille;
  int check_no_stall;
  int watchdog_cycles;

  int cycles = 0;
  int next_step = 0;
  int checked = 0;
  int blocks_done = 0;
  int input_stalls = 0;
  int first_accept = -1;
  int final_accept = -1;
  int last_accept_cycle = -1;
  int latency_max = 0;
  int latency_min = 1 << 30;
  int block_last_cycle[$];
  int reset_every;
  int reset_left = 5;
  int resets = 0;
  int lost_bits = 0;
  int accepted = 0;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  // Files
  initial begin
    string dir;
    int fd;
    int depth;
    step_t step;
    bit_t expect_bit;
    if (!$value$plusargs("outdir=%s", dir)) dir = ".";
    if (!$value$plusargs("in_gap=%d", in_gap_permille)) in_gap_permille = 0;
    if (!$value$plusargs("out_stall=%d", out_stall_permille)) out_stall_permille = 0;
    if (!$value$plusargs("no_stall=%d", check_no_stall)) check_no_stall = 0;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = 0;
    if (!$value$plusargs("depth=%d", depth)) depth = TRACEBACK_DEPTH;
    if (depth != TRACEBACK_DEPTH) fail("stimulus depth differs from TRACEBACK_DEPTH");

    fd = $fopen({dir, "/stim.txt"}, "r");
    if (fd == 0) fail("cannot open stim.txt");
    while ($fscanf(
        fd, "%d %d %d %d %d", step.llr_a, step.llr_b, step.first, step.last, step.tag
    ) == 5)
    steps.push_back(step);
    $fclose(fd);

    fd = $fopen({dir, "/expect.txt"}, "r");
    if (fd == 0) fail("cannot open expect.txt");
    while ($fscanf(
        fd, "%d %d %d", expect_bit.value, expect_bit.last, expect_bit.tag
    ) == 3)
    expected.push_back(expect_bit);
    $fclose(fd);

    if (steps.size() == 0 || steps.size() != expected.size())
      fail("stimulus and expected sizes differ");
    watchdog_cycles = 4 * steps.size() + 20000;
    $display("%0d steps, depth %0d, input gaps %0d, output stalls %0d (permille)", steps.size(),
             TRACEBACK_DEPTH, in_gap_permille, out_stall_permille);
  end

  initial begin
    trellis.valid = 1'b0;
    bits.ready = 1'b0;
  end

  task automatic present(int index);
    trellis.valid <= 1'b1;
    trellis.llr[0] <= LLR_W'(steps[index].llr_a);
    trellis.llr[1] <= LLR_W'(steps[index].llr_b);
    trellis.first <= steps[index].first != 0;
    trellis.last <= steps[index].last != 0;
    trellis.tag <= TAG_W'(steps[index].tag);
  endtask

  task automatic idle();
    trellis.valid <= 1'b0;
    trellis.llr   <= 'x;
    trellis.first <= 1'bx;
    trellis.last  <= 1'bx;
    trellis.tag   <= 'x;
  endtask

  task automatic finish();
    $display("%0d bits in %0d blocks match the model, %0d resets", checked - lost_bits,
             blocks_done, resets);
    $display("input: %0d steps accepted over %0d cycles, %0d stall cycles", accepted,
             final_accept - first_accept + 1, input_stalls);
    $display("final traceback: last step to last bit %0d..%0d cycles (limit %0d)", latency_min,
             latency_max, LATENCY_LIMIT);
    if (check_no_stall != 0) begin
      if (input_stalls != 0) fail("input stalled while the output was ready");
      if (final_accept - first_accept + 1 != accepted) fail("input steps were not back to back");
      if (latency_max > LATENCY_LIMIT) fail("final traceback over its limit");
    end
    $display("TEST PASSED");
    $finish;
  endtask

  // Monitor, then driver, in one process so that a reset never races a check
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog_cycles)
      fail($sformatf("watchdog after %0d cycles, %0d bits checked", cycles, checked));

    if (rst_n && bits.valid && bits.ready) begin
      bit_t want;
      if (checked >= expected.size()) fail("more output bits than steps");
      want = expected[checked];
      if (bits.data !== 1'(want.value) || bits.last !== 1'(want.last) || bits.tag !== TAG_W'(want.tag))
        fail($sformatf(
             "bit %0d: got data %b last %b tag %0d, expected %0d %0d %0d",
             checked,
             bits.data,
             bits.last,
             bits.tag,
             want.value,
             want.last,
             want.tag
             ));
      if (bits.last) begin
        int latency;
        if (block_last_cycle.size() == 0) fail("block ended before its last step was accepted");
        latency = cycles - block_last_cycle.pop_front();
        if (latency > latency_max) latency_max = latency;
        if (latency < latency_min) latency_min = latency;
        blocks_done++;
      end
      checked++;
    end

    if (rst_n && trellis.valid && trellis.ready) begin
      if (first_accept < 0) first_accept = cycles;
      final_accept = cycles;
      accepted++;
      if (steps[next_step].last != 0) block_last_cycle.push_back(cycles);
      next_step++;
    end else if (rst_n && trellis.valid) begin
      input_stalls++;
    end

    if (checked == expected.size()) finish();

    // A reset in mid-traffic loses the block in progress and everything not yet
    // delivered, and input restarts at the next block. The first step after the
    // reset is presented in the first cycle out of reset.
    if (reset_every != 0 && cycles % reset_every == reset_every - 1) begin
      int restart;
      restart = next_step;
      while (restart < steps.size() && steps[restart].first == 0) restart++;
      lost_bits += restart - checked;
      checked   = restart;
      next_step = restart;
      block_last_cycle.delete();
      resets++;
      rst_n <= 1'b0;
      reset_left = 3;
      idle();
      if (checked == expected.size()) finish();
    end else if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        if (next_step < steps.size()) present(next_step);
      end
    end else if (rst_n) begin
      if (trellis.valid && !trellis.ready) begin
        // hold
      end else if (next_step < steps.size() && $urandom_range(999) >= in_gap_permille) begin
        present(next_step);
      end else begin
        idle();
      end
      bits.ready <= $urandom_range(999) >= out_stall_permille;
    end
  end

endmodule
