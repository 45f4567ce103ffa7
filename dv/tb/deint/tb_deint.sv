// Deinterleaver testbench: every MCS and stream index, compared with the model
module tb_deint;
  import dvr_pkg::*;

  localparam int FLUSH_TAIL = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  dvr_pkt_if pkt ();
  dvr_llr_if llr ();
  dvr_trellis_if trellis ();

  dvr_deint dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .pkt    (pkt),
      .llr    (llr),
      .trellis(trellis)
  );

  typedef struct {
    bit is_param;
    bit is_flush;
    bit is_mark;
    bit is_late;
    int restart;
    int tag;
    int stream;
    int nbpsc;
    int last;
    int opens;
    int mcs;
    int num_sym;
    int value[MAX_BPSC];
  } item_t;

  typedef struct {
    int llr_a;
    int llr_b;
    int first;
    int last;
    int tag;
    int nbpsc;
    int flushed;
  } step_t;

  item_t items[$];
  step_t expected[$];
  int in_stall_permille;
  int out_stall_permille;
  int check_rate;
  int watchdog_cycles;

  int cycles = 0;
  int next_item = 0;
  int checked = 0;
  int blocks = 0;
  int block_gaps = 0;
  int rate_blocks = 0;
  bit in_block = 0;
  int open_cycles[$];
  int skipped = 0;
  int flushed_tag = -1;
  int after_flush = 0;
  int reset_every;
  int reset_left = 5;
  int resets = 0;
  int lost = 0;
  int delivered_flushed = 0;
  bit late_offered = 0;
  int late_taken = 0;
  int late_dropped = 0;
  bit late_full;
  int latency_min = 1 << 30;
  int latency_max = 0;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  // Files
  initial begin
    string dir;
    string kind;
    int fd;
    item_t item;
    step_t step;
    if (!$value$plusargs("outdir=%s", dir)) dir = ".";
    if (!$value$plusargs("in_stall=%d", in_stall_permille)) in_stall_permille = 0;
    if (!$value$plusargs("out_stall=%d", out_stall_permille)) out_stall_permille = 0;
    if (!$value$plusargs("check_rate=%d", check_rate)) check_rate = 0;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = 0;
    late_full = $test$plusargs("late_full");

    fd = $fopen({dir, "/items.txt"}, "r");
    if (fd == 0) fail("cannot open items.txt");
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      item = '{default: 0};
      if (kind == "P") begin
        item.is_param = 1;
        if ($fscanf(fd, "%d %d %d", item.tag, item.mcs, item.num_sym) != 3)
          fail("bad parameter line");
      end else if (kind == "B") begin
        item.is_mark = 1;
        if ($fscanf(fd, "%d", item.restart) != 1) fail("bad packet mark");
      end else if (kind == "F") begin
        item.is_flush = 1;
        if ($fscanf(fd, "%d", item.tag) != 1) fail("bad flush line");
      end else begin
        item.is_late = kind == "L";
        if ($fscanf(
                fd,
                "%d %d %d %d %d %d %d %d %d %d %d",
                item.tag,
                item.stream,
                item.nbpsc,
                item.last,
                item.opens,
                item.value[0],
                item.value[1],
                item.value[2],
                item.value[3],
                item.value[4],
                item.value[5]
            ) != 11)
          fail("bad subcarrier line");
      end
      items.push_back(item);
    end
    $fclose(fd);

    fd = $fopen({dir, "/expect.txt"}, "r");
    if (fd == 0) fail("cannot open expect.txt");
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d",
        step.llr_a,
        step.llr_b,
        step.first,
        step.last,
        step.tag,
        step.nbpsc,
        step.flushed
    ) == 7)
    expected.push_back(step);
    $fclose(fd);

    if (items.size() == 0 || expected.size() == 0) fail("empty stimulus");
    watchdog_cycles = 8 * (items.size() + expected.size()) + 10000;
    $display("%0d input items, %0d expected steps, stalls in %0d out %0d (permille)", items.size(),
             expected.size(), in_stall_permille, out_stall_permille);
  end

  initial begin
    llr.valid = 1'b0;
    pkt.param_valid = 1'b0;
    pkt.flush_valid = 1'b0;
    pkt.param = '0;
    trellis.ready = 1'b0;
  end

  task automatic finish();
    $display("%0d steps match the model, %0d blocks ended, %0d resets", checked - skipped - lost,
             blocks, resets);
    $display("flushed blocks: %0d steps delivered, %0d dropped", delivered_flushed, skipped);
    $display("subcarriers in the cycle of their flush: %0d taken, %0d left to the demapper",
             late_taken, late_dropped);
    if (late_full && late_dropped == 0)
      fail("no flush met a subcarrier of its tag at a full buffer");
    $display("first symbol's last subcarrier to the block's first step: %0d..%0d cycles",
             latency_min, latency_max);
    if (check_rate != 0)
      $display("%0d blocks at 48 or more steps per symbol ran without an idle cycle", rate_blocks);
    $display("TEST PASSED");
    $finish;
  endtask

  task automatic check_step();
    step_t want;

    // Only steps already queued may leave after a flush
    if (int'(trellis.tag) == flushed_tag) begin
      after_flush++;
      if (after_flush > FLUSH_TAIL)
        fail($sformatf("%0d steps of flushed tag %0d after the flush", after_flush, flushed_tag));
    end else begin
      flushed_tag = -1;
    end

    // Steps of a flushed block left undelivered are passed over
    while (checked < expected.size() && expected[checked].flushed != 0 &&
           (trellis.tag != TAG_W'(expected[checked].tag) ||
            (trellis.first && expected[checked].first == 0))) begin
      checked++;
      skipped++;
    end
    if (checked >= expected.size()) fail("more steps than expected");
    want = expected[checked];
    if (want.flushed != 0) delivered_flushed++;
    if ($signed(
            trellis.llr[0]
        ) != want.llr_a || $signed(
            trellis.llr[1]
        ) != want.llr_b || trellis.first !== 1'(want.first) || trellis.last !== 1'(want.last) ||
            trellis.tag !== TAG_W'(want.tag))
      fail($sformatf(
           "step %0d: got %0d %0d first %b last %b tag %0d, expected %0d %0d %0d %0d %0d",
           checked,
           $signed(
               trellis.llr[0]
           ),
           $signed(
               trellis.llr[1]
           ),
           trellis.first,
           trellis.last,
           trellis.tag,
           want.llr_a,
           want.llr_b,
           want.first,
           want.last,
           want.tag
           ));

    if (trellis.first && want.flushed == 0) begin
      int latency;
      if (open_cycles.size() == 0) fail("block started before its first symbol was complete");
      latency = cycles - open_cycles.pop_front();
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
    end
    if (trellis.first) begin
      in_block   = 1;
      block_gaps = 0;
    end
    if (trellis.last) begin
      in_block = 0;
      blocks++;
      // Blocks of 48 or more steps per symbol are never starved by the input
      if (want.nbpsc >= 2 && want.flushed == 0) begin
        rate_blocks++;
        if (check_rate != 0 && block_gaps != 0)
          fail($sformatf("block %0d had %0d idle cycles inside it", blocks, block_gaps));
      end
    end
    checked++;
  endtask

  task automatic idle();
    llr.valid <= 1'b0;
    llr.data  <= 'x;
    llr.last  <= 1'bx;
  endtask

  task automatic drive_subcarrier(int index);
    llr.valid <= 1'b1;
    llr.tag <= TAG_W'(items[index].tag);
    llr.stream <= STREAM_W'(items[index].stream);
    llr.modulation <= modulation_e'(items[index].nbpsc);
    llr.last <= items[index].last != 0;
    for (int b = 0; b < MAX_BPSC; b++) llr.data[b] <= LLR_W'(items[index].value[b]);
  endtask

  // Next item: a packet mark, a parameter broadcast, a flush or a subcarrier.
  // A late subcarrier comes in the cycle of the flush before it, as the
  // demapper's output can still hold one of the flushed tag then. If the
  // deinterleaver does not take it in that cycle, the demapper drops it.
  task automatic drive();
    bit offered;
    offered = late_offered;
    late_offered = 0;
    pkt.param_valid <= 1'b0;
    pkt.flush_valid <= 1'b0;
    if (offered && llr.valid && !llr.ready) begin
      late_dropped++;
      next_item++;
      idle();
    end else if (llr.valid && !llr.ready) begin
      // hold
    end else if (next_item < items.size() && items[next_item].is_mark) begin
      idle();
      next_item++;
    end else if (next_item < items.size() && items[next_item].is_param) begin
      idle();
      pkt.param_valid <= 1'b1;
      pkt.param_tag <= TAG_W'(items[next_item].tag);
      pkt.param.mcs <= 3'(items[next_item].mcs);
      pkt.param.num_sym <= SYM_W'(items[next_item].num_sym);
      // A tag whose parameters come again is in use again
      if (items[next_item].tag == flushed_tag) flushed_tag = -1;
      next_item++;
    end else if (next_item < items.size() && items[next_item].is_flush) begin
      idle();
      pkt.flush_valid <= 1'b1;
      pkt.flush_tag   <= TAG_W'(items[next_item].tag);
      flushed_tag = items[next_item].tag;
      after_flush = 0;
      next_item++;
      if (next_item < items.size() && items[next_item].is_late) begin
        drive_subcarrier(next_item);
        late_offered = 1;
      end
    end else if (next_item < items.size() && (items[next_item].is_late || $urandom_range(
            999
        ) >= in_stall_permille)) begin
      drive_subcarrier(next_item);
    end else begin
      idle();
    end
  endtask

  // Monitor, then driver, in one process so that a reset never races a check
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog_cycles)
      fail($sformatf("watchdog after %0d cycles, %0d steps checked", cycles, checked));

    if (rst_n) begin
      if (in_block && !trellis.valid) block_gaps++;
      if (trellis.valid && trellis.ready) check_step();
      if (llr.valid && llr.ready) begin
        if (items[next_item].opens != 0) open_cycles.push_back(cycles);
        if (late_offered) late_taken++;
        next_item++;
      end
    end
    if (checked == expected.size()) finish();

    // A reset in mid-traffic loses every packet not yet delivered in full, and
    // input restarts at the next packet, in the first cycle out of reset.
    if (reset_every != 0 && cycles % reset_every == reset_every - 1) begin
      while (next_item < items.size() && !items[next_item].is_mark) next_item++;
      if (next_item < items.size()) begin
        lost += items[next_item].restart - checked;
        checked = items[next_item].restart;
      end else begin
        lost += expected.size() - checked;
        checked = expected.size();
      end
      open_cycles.delete();
      flushed_tag = -1;
      in_block = 0;
      resets++;
      late_offered = 0;
      rst_n <= 1'b0;
      reset_left = 3;
      idle();
      pkt.param_valid <= 1'b0;
      pkt.flush_valid <= 1'b0;
      if (checked == expected.size()) finish();
    end else if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        drive();
      end
    end else if (rst_n) begin
      drive();
      trellis.ready <= $urandom_range(999) >= out_stall_permille;
    end
  end

endmodule
