// FD buffer testbench: FFT bursts from gen.py, three random readers, flush and overrun
module tb_fdbuf;
  import dvr_pkg::*;
  import dvr_tb_pkg::dvr_random;

  parameter int NUM_CHAINS = 4;

  localparam int PIPES = NUM_CHAINS / 2;
  localparam int SLOTS = 8;
  localparam int SLOT_W = 3;
  localparam int READERS = 3;
  localparam int DESC_W = TAG_W + 3 + SYM_W + SLIP_W + EXP_W;
  localparam int MAX_SYMBOLS = 1024;
  localparam int MAX_PACKETS = 64;
  localparam longint WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail($sformatf("watchdog at cycle %0d", cycle));
  end

  // Stimulus
  int num_symbols;
  int chain_mask_value;
  int sym_tag[MAX_SYMBOLS];
  int sym_kind[MAX_SYMBOLS];
  int sym_index[MAX_SYMBOLS];
  int sym_slips[MAX_SYMBOLS];
  int sym_exponent[MAX_SYMBOLS];
  int sym_packet[MAX_SYMBOLS];
  int sym_mark[MAX_SYMBOLS];
  int bin_re[MAX_SYMBOLS][NUM_CHAINS][FFT_SIZE];
  int bin_im[MAX_SYMBOLS][NUM_CHAINS][FFT_SIZE];
  string case_name;

  // Random streams, one for each process that draws. Each stream depends only
  // on the seed and on its own draws, so the order in which the simulator
  // runs the processes never changes what they draw. The seed is +seed, which
  // gen.py takes as well, or else the simulator's +verilator+seed.
  int seed;
  dvr_random pipe_rng[PIPES];
  dvr_random reader_rng[READERS];
  dvr_random flush_rng;

  function automatic int unsigned stream_seed(input int index);
    return {seed[27:0], 4'(index)};
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    for (int p = 0; p < PIPES; p++) pipe_rng[p] = new(stream_seed(p));
    for (int r = 0; r < READERS; r++) reader_rng[r] = new(stream_seed(PIPES + r));
    flush_rng = new(stream_seed(PIPES + READERS));
    $display("seed %0d", seed);
  end

  initial begin
    string outdir;
    int fd;
    int count;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    if (!$value$plusargs("case=%s", case_name)) case_name = "traffic";
    fd = $fopen({outdir, "/stim.txt"}, "r");
    if (fd == 0) fail("no stim.txt");
    count = $fscanf(fd, "%d %d", num_symbols, chain_mask_value);
    if (count != 2 || num_symbols < 1 || num_symbols > MAX_SYMBOLS) fail("bad symbol count");
    for (int n = 0; n < num_symbols; n++) begin
      count = $fscanf(fd, "%d %d %d %d %d %d %d", sym_tag[n], sym_kind[n], sym_index[n],
                      sym_slips[n], sym_exponent[n], sym_packet[n], sym_mark[n]);
      if (count != 7) fail($sformatf("bad header of symbol %0d", n));
      for (int c = 0; c < NUM_CHAINS; c++) begin
        for (int k = 0; k < FFT_SIZE; k++) begin
          count = $fscanf(fd, "%d %d", bin_re[n][c][k], bin_im[n][c][k]);
          if (count != 2) fail($sformatf("bad bin %0d of symbol %0d", k, n));
        end
      end
    end
    $fclose(fd);
  end

  // DUT
  logic [NUM_CHAINS-1:0] chain_mask;
  logic [SLOTS-1:0] slot_full;
  logic [SLOTS-1:0][DESC_W-1:0] slot_desc;
  logic [SLOT_W:0] free_count;
  logic slot_available;

  // With +priority=N the chest reader asks for priority on about N% of its
  // reads, at most once between two reads granted in turn, as the chest does
  int priority_percent = 0;
  logic chest_priority = 1'b0;
  bit chest_in_turn = 1'b1;
  int priority_reads = 0;
  int priority_contended = 0;

  initial void'($value$plusargs("priority=%d", priority_percent));

  dvr_bin_if spectrum[PIPES] ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) chest_rd ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) track_rd ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) det_rd ();
  dvr_pkt_if pkt ();
  dvr_event_if done ();
  dvr_event_if overrun ();
  dvr_event_if boundary ();

  dvr_fdbuf #(
      .NUM_CHAINS(NUM_CHAINS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .chain_mask(chain_mask),
      .spectrum(spectrum),
      .chest_rd(chest_rd),
      .track_rd(track_rd),
      .det_rd(det_rd),
      .pkt(pkt),
      .boundary(boundary),
      .done(done),
      .overrun(overrun),
      .slot_full(slot_full),
      .slot_desc(slot_desc),
      .free_count(free_count),
      .slot_available(slot_available)
  );

  assign chain_mask = NUM_CHAINS'(chain_mask_value);

  // Pipeline drive signals
  logic bin_valid[PIPES];
  bin_t bin_data[PIPES];
  logic [BIN_IDX_W-1:0] bin_index[PIPES];
  logic bin_last[PIPES];
  burst_tag_t bin_tag[PIPES];
  logic [EXP_W-1:0] bin_exponent[PIPES];

  for (genvar p = 0; p < PIPES; p++) begin : g_pipe_if
    assign spectrum[p].valid = bin_valid[p];
    assign spectrum[p].data = bin_data[p];
    assign spectrum[p].index = bin_index[p];
    assign spectrum[p].last = bin_last[p];
    assign spectrum[p].tag = bin_tag[p];
    assign spectrum[p].exponent = bin_exponent[p];
    assign spectrum[p].overflow = 1'b0;
  end

  // Reader drive signals
  logic rd_valid[READERS];
  logic [SLOT_W-1:0] rd_slot[READERS];
  logic [BIN_IDX_W-1:0] rd_bin[READERS];
  logic rd_release[READERS];
  logic rd_ready[READERS];
  logic rsp_valid[READERS];
  bin_t [NUM_CHAINS-1:0] rsp_data[READERS];

  assign chest_rd.req_valid = rd_valid[0];
  assign chest_rd.req_slot = rd_slot[0];
  assign chest_rd.req_bin = rd_bin[0];
  assign chest_rd.req_release = rd_release[0];
  assign chest_rd.req_priority = chest_priority;
  assign rd_ready[0] = chest_rd.req_ready;
  assign rsp_valid[0] = chest_rd.rsp_valid;
  assign rsp_data[0] = chest_rd.rsp_data;
  assign track_rd.req_valid = rd_valid[1];
  assign track_rd.req_slot = rd_slot[1];
  assign track_rd.req_bin = rd_bin[1];
  assign track_rd.req_release = rd_release[1];
  assign rd_ready[1] = track_rd.req_ready;
  assign rsp_valid[1] = track_rd.rsp_valid;
  assign rsp_data[1] = track_rd.rsp_data;
  assign det_rd.req_valid = rd_valid[2];
  assign det_rd.req_slot = rd_slot[2];
  assign det_rd.req_bin = rd_bin[2];
  assign det_rd.req_release = rd_release[2];
  assign rd_ready[2] = det_rd.req_ready;
  assign rsp_valid[2] = det_rd.rsp_valid;
  assign rsp_data[2] = det_rd.rsp_data;

  logic flush_valid = 1'b0;
  logic [TAG_W-1:0] flush_tag = '0;

  assign pkt.param_valid = 1'b0;
  assign pkt.param_tag = '0;
  assign pkt.param = '0;
  assign pkt.flush_valid = flush_valid;
  assign pkt.flush_tag = flush_tag;

  logic boundary_valid = 1'b0;
  logic [TAG_W-1:0] boundary_tag = '0;

  assign boundary.valid = boundary_valid;
  assign boundary.tag = boundary_tag;
  assign boundary.data = '0;

  function automatic int bitrev(input int value);
    int result = 0;
    for (int b = 0; b < BIN_IDX_W; b++) if (value[b]) result |= 1 << (BIN_IDX_W - 1 - b);
    return result;
  endfunction

  function automatic int owner_mask(input int kind);
    return (kind == int'(SYM_HDR) || kind == int'(SYM_DATA)) ? 6 : 1;
  endfunction

  // Scoreboard state
  bit dead[MAX_PACKETS];
  bit closed[MAX_PACKETS];
  int started[PIPES];
  int done_count[MAX_SYMBOLS];
  int reads_done[MAX_SYMBOLS];
  int slot_symbol[SLOTS];
  int owned[READERS][$];
  bit block_tag[4];
  int busy_tag[READERS];
  bit hold_readers = 1'b0;
  int overrun_events = 0;
  int overrun_bad = 0;
  int bins_checked = 0;
  int reads_issued = 0;
  int peak_held = 0;
  int max_wait[READERS];
  int flushes = 0;

  // With +late_bursts the symbol on its way at a flush and the one after it
  // still come out, as the window unit and the FFT hold them then
  bit late_bursts;
  int late_until[MAX_PACKETS];

  initial begin
    late_bursts = $test$plusargs("late_bursts");
    for (int n = 0; n < MAX_PACKETS; n++) late_until[n] = -1;
  end

  function automatic bit sent(input int n);
    return !dead[sym_packet[n]] || n <= late_until[sym_packet[n]];
  endfunction

  // Symbol sequencer and pipeline drivers
  int allowed = 0;

  task automatic drive_burst(input int p, input int n, input int c);
    repeat (pipe_rng[p].range(0, 4)) @(posedge clk);
    #1;
    if (!sent(n)) return;
    for (int i = 0; i < FFT_SIZE; i++) begin
      int k;
      k = bitrev(i);
      bin_valid[p] = 1'b1;
      bin_data[p] = '{re: 16'(bin_re[n][c][k]), im: 16'(bin_im[n][c][k])};
      bin_index[p] = BIN_IDX_W'(k);
      bin_last[p] = i == FFT_SIZE - 1;
      bin_tag[p] = '{
          tag: TAG_W'(sym_tag[n]),
          kind: sym_kind_e'(sym_kind[n]),
          index: SYM_W'(sym_index[n]),
          chain: CHAIN_W'(c),
          slips: SLIP_W'(sym_slips[n])
      };
      bin_exponent[p] = EXP_W'(sym_exponent[n]);
      if (i == 0) started[p] = n + 1;
      @(posedge clk);
      #1;
      bin_valid[p] = 1'b0;
      if (pipe_rng[p].range(0, 15) == 0) begin
        repeat (pipe_rng[p].range(1, 3)) @(posedge clk);
        #1;
      end
    end
  endtask

  // With +all_bursts disabled chains send their bursts too, as the window unit does
  bit all_bursts;

  initial all_bursts = $test$plusargs("all_bursts");

  for (genvar p = 0; p < PIPES; p++) begin : g_driver
    initial begin
      bin_valid[p] = 1'b0;
      bin_last[p] = 1'b0;
      started[p] = 0;
      wait (rst_n);
      for (int n = 0; n < num_symbols; n++) begin
        while (allowed <= n) @(posedge clk);
        @(posedge clk);
        for (int c = 2 * p; c < 2 * p + 2; c++) begin
          if ((chain_mask_value[c] || all_bursts) && sent(n)) drive_burst(p, n, c);
        end
        started[p] = n + 1;
      end
    end
  end

  function automatic bit all_started(input int n);
    for (int p = 0; p < PIPES; p++) if (started[p] < n) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    wait (rst_n);
    for (int n = 0; n < num_symbols; n++) begin
      if (n > 0) begin
        while (!all_started(n)) @(posedge clk);
        repeat (2) @(posedge clk);
      end
      if (sym_mark[n] == 2) begin
        while (free_count != 0) @(posedge clk);
        allowed = n + 1;
        while (!all_started(n + 1)) @(posedge clk);
        repeat (200) @(posedge clk);
        if (overrun_events != $countones(chain_mask_value))
          fail($sformatf("%0d overrun events for %0d bursts", overrun_events,
                         $countones(chain_mask_value)));
        if (overrun_bad != 0) fail("overrun event with the wrong tag or symbol");
        if (free_count != 0) fail("a slot changed while overrun bursts were dropped");
        dead[sym_packet[n]] = 1'b1;
        closed[sym_packet[n]] = 1'b1;
        hold_readers = 1'b0;
        continue;
      end
      while (!slot_available) @(posedge clk);

      // A packet's fine boundary comes before its T1
      if (sym_kind[n] == int'(SYM_T1)) begin
        #1;
        boundary_valid = 1'b1;
        boundary_tag = TAG_W'(sym_tag[n]);
        @(posedge clk);
        #1;
        boundary_valid = 1'b0;
      end
      allowed = n + 1;
    end
  end

  // Events, sampled between edges
  always @(negedge clk) begin
    if (rst_n && done.valid) begin
      int slot;
      int kind;
      int index;
      int found;
      slot = int'(done.data[SLOT_W+DESC_W-1-:SLOT_W]);
      kind = int'(slot_desc[slot][DESC_W-TAG_W-1-:3]);
      index = int'(slot_desc[slot][SYM_W+SLIP_W+EXP_W-1-:SYM_W]);
      found = -1;
      for (int n = 0; n < num_symbols; n++) begin
        if (sym_tag[n] == int'(done.tag) && sym_kind[n] == kind && sym_index[n] == index &&
            done_count[n] == 0 && found < 0 && allowed > n && !closed[sym_packet[n]])
          found = n;
      end
      if (found < 0) fail($sformatf("completion of slot %0d matches no open symbol", slot));
      if (!slot_full[slot]) fail("completion of a slot that is not held");
      if (int'(slot_desc[slot][EXP_W-1:0]) != sym_exponent[found] ||
          int'($signed(slot_desc[slot][SLIP_W+EXP_W-1-:SLIP_W])) != sym_slips[found])
        fail($sformatf("descriptor of symbol %0d", found));
      done_count[found]++;
      if ($test$plusargs("debug")) $display("%0d done slot %0d symbol %0d", cycle, slot, found);
      slot_symbol[slot] = found;
      if (!dead[sym_packet[found]]) begin
        for (int r = 0; r < READERS; r++) if (owner_mask(kind) & (1 << r)) owned[r].push_back(slot);
      end
    end
    if (rst_n && overrun.valid) begin
      overrun_events++;
      if (case_name != "overrun") fail("overrun event with slots to spare");
      if (int'(overrun.tag) != 2 || overrun.data[SYM_W-1:0] != '0 ||
          overrun.data[SYM_W+2-:3] != 3'(SYM_DATA))
        overrun_bad++;
    end
    if ($countones(slot_full) > peak_held) peak_held = $countones(slot_full);
  end

  // Readers
  int expect_symbol[READERS][$];
  int expect_bin[READERS][$];

  for (genvar r = 0; r < READERS; r++) begin : g_reader
    int waiting = 0;

    always @(negedge clk) begin
      if (rst_n && rsp_valid[r]) begin
        int n;
        int k;
        if (expect_symbol[r].size() == 0) fail($sformatf("reader %0d: stray response", r));
        n = expect_symbol[r].pop_front();
        k = expect_bin[r].pop_front();
        for (int c = 0; c < NUM_CHAINS; c++) begin
          int want_re;
          int want_im;
          want_re = chain_mask_value[c] ? bin_re[n][c][k] : 0;
          want_im = chain_mask_value[c] ? bin_im[n][c][k] : 0;
          if (int'(rsp_data[r][c].re) != want_re || int'(rsp_data[r][c].im) != want_im)
            fail($sformatf("reader %0d symbol %0d chain %0d bin %0d: %0d %0d, want %0d %0d",
                           r, n, c, k, rsp_data[r][c].re, rsp_data[r][c].im, want_re, want_im));
        end
        bins_checked++;
      end
      if (rst_n && rd_valid[r] && !rd_ready[r]) begin
        waiting++;
        if (waiting > max_wait[r]) max_wait[r] = waiting;
      end else begin
        waiting = 0;
      end
    end

    initial begin
      rd_valid[r] = 1'b0;
      rd_release[r] = 1'b0;
      busy_tag[r] = -1;
      wait (rst_n);
      forever begin
        int pick;
        int slot;
        int n;
        int order[$];
        int count;
        @(posedge clk);
        #1;
        if (hold_readers || owned[r].size() == 0) continue;
        if ((cycle / 3000) % 2 == 1) begin
          repeat (reader_rng[r].range(0, 300)) @(posedge clk);
          #1;
          if (hold_readers || owned[r].size() == 0) continue;
        end
        pick = reader_rng[r].range(0, owned[r].size() - 1);
        slot = owned[r][pick];
        n = slot_symbol[slot];
        if (block_tag[sym_tag[n]]) continue;
        owned[r].delete(pick);
        if ($test$plusargs("debug")) $display("%0d reader %0d picks slot %0d symbol %0d", cycle, r, slot, n);
        busy_tag[r] = sym_tag[n];
        count = reader_rng[r].range(0, 3) == 0 ? reader_rng[r].range(1, FFT_SIZE) : FFT_SIZE;
        order.delete();
        for (int k = 0; k < FFT_SIZE; k++) order.push_back(k);
        for (int k = FFT_SIZE - 1; k > 0; k--) begin
          int other;
          int value;
          other = reader_rng[r].range(0, k);
          value = order[k];
          order[k] = order[other];
          order[other] = value;
        end
        for (int j = 0; j < count; j++) begin
          rd_valid[r] = 1'b1;
          rd_slot[r] = SLOT_W'(slot);
          rd_bin[r] = BIN_IDX_W'(order[j]);
          rd_release[r] = j == count - 1;
          if (r == 0 && priority_percent > 0)
            chest_priority = chest_in_turn && reader_rng[r].range(0, 99) < priority_percent;
          forever begin
            @(negedge clk);
            if (r == 0 && chest_priority && !rd_ready[r]) fail("priority read not granted at once");
            if (rd_ready[r]) break;
          end
          if (r == 0) begin
            chest_in_turn = !chest_priority;
            if (chest_priority) priority_reads++;
            if (chest_priority && (rd_valid[1] || rd_valid[2])) priority_contended++;
          end
          expect_symbol[r].push_back(n);
          expect_bin[r].push_back(order[j]);
          reads_issued++;
          @(posedge clk);
          #1;
          rd_valid[r] = 1'b0;
          if (r == 0) chest_priority = 1'b0;
          if (reader_rng[r].range(0, 3) == 0) begin
            repeat (reader_rng[r].range(1, 3)) @(posedge clk);
            #1;
          end
        end
        reads_done[n]++;
        busy_tag[r] = -1;
      end
    end
  end

  // Flushes, raised while a marked symbol is on its way
  initial begin
    wait (rst_n);
    for (int n = 0; n < num_symbols; n++) begin
      if (sym_mark[n] != 1) continue;
      while (started[0] <= n && started[PIPES-1] <= n) @(posedge clk);
      repeat (flush_rng.range(0, 40)) @(posedge clk);
      #1;
      block_tag[sym_tag[n]] = 1'b1;
      dead[sym_packet[n]] = 1'b1;
      if (late_bursts) late_until[sym_packet[n]] = n + 1;
      while (busy_tag[0] == sym_tag[n] || busy_tag[1] == sym_tag[n] || busy_tag[2] == sym_tag[n])
      begin
        @(posedge clk);
        #1;
      end
      flush_valid = 1'b1;
      if ($test$plusargs("debug")) $display("%0d flush tag %0d", cycle, sym_tag[n]);
      flush_tag = TAG_W'(sym_tag[n]);
      @(posedge clk);
      #1;
      flush_valid = 1'b0;
      closed[sym_packet[n]] = 1'b1;
      flushes++;
      if ($test$plusargs("debug")) $display("%0d before removal owned %p %p %p", cycle, owned[0], owned[1], owned[2]);
      for (int r = 0; r < READERS; r++) begin
        for (int i = owned[r].size() - 1; i >= 0; i--) begin
          if (sym_tag[slot_symbol[owned[r][i]]] == sym_tag[n]) owned[r].delete(i);
        end
      end
      if ($test$plusargs("debug")) $display("%0d after flush owned %p %p %p", cycle, owned[0], owned[1], owned[2]);
      block_tag[sym_tag[n]] = 1'b0;
    end
  end

  // Reset, run and final checks
  initial begin
    for (int r = 0; r < READERS; r++) max_wait[r] = 0;
    hold_readers = case_name == "overrun";
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    while (allowed != num_symbols || !all_started(num_symbols)) @(posedge clk);
    repeat (200) @(posedge clk);
    while (owned[0].size() + owned[1].size() + owned[2].size() != 0 || busy_tag[0] >= 0 ||
           busy_tag[1] >= 0 || busy_tag[2] >= 0)
      @(posedge clk);
    repeat (20) @(posedge clk);

    for (int n = 0; n < num_symbols; n++) begin
      int readers;
      readers = $countones(owner_mask(sym_kind[n]));
      if (dead[sym_packet[n]]) begin
        if (done_count[n] > 1) fail($sformatf("symbol %0d completed twice", n));
        continue;
      end
      if (done_count[n] != 1) fail($sformatf("symbol %0d completed %0d times", n, done_count[n]));
      if (reads_done[n] != readers)
        fail($sformatf("symbol %0d read by %0d of %0d readers", n, reads_done[n], readers));
    end
    if (free_count != SLOTS) fail($sformatf("%0d slots free at the end", free_count));
    if (expect_symbol[0].size() + expect_symbol[1].size() + expect_symbol[2].size() != 0)
      fail("responses missing");
    if (case_name == "overrun" && overrun_events == 0) fail("no overrun event");
    if (case_name == "flush" && flushes == 0) fail("no flush");
    if (priority_percent > 0) begin
      $display("priority reads %0d, %0d of them while another reader asked", priority_reads,
               priority_contended);
      if (priority_contended == 0) fail("no priority read met another reader");
    end
    $display("symbols %0d, bins checked %0d, reads %0d, flushes %0d, overruns %0d, peak held %0d",
             num_symbols, bins_checked, reads_issued, flushes, overrun_events, peak_held);
    $display("longest wait for a grant: chest %0d, tracker %0d, detector %0d cycles", max_wait[0],
             max_wait[1], max_wait[2]);
    $display("TEST PASSED");
    $finish;
  end

endmodule
