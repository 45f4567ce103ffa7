// Demapper testbench: file-driven subcarriers, random stalls on both sides
module tb_demap;
  import dvr_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int TAG_ROWS = 192;
  localparam int FLUSH_AT = 96;
  localparam int FILL_ROWS = 6;
  localparam int QUIET_CYCLES = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  dvr_pkt_if pkt ();
  dvr_soft_if symbol ();
  dvr_llr_if llr ();

  dvr_demap dut (
      .clk(clk),
      .rst_n(rst_n),
      .pkt(pkt),
      .soft_in(symbol),
      .llr_out(llr)
  );

  typedef struct {
    int re;
    int im;
    int sinr;
    int nbpsc;
    int stream;
    int last;
    int tag;
    int llr[MAX_BPSC];
  } row_t;

  row_t rows[$];
  int pending[$];
  int checked = 0;
  int cycles = 0;
  int in_stall_permille;
  int out_stall_permille;
  int flush_hold;
  bit hold_out = 1'b0;
  bit driven = 1'b0;
  int quiet = 0;
  int flushes = 0;
  int dropped = 0;
  bit flushed[MAX_PACKETS];
  int flush_cycle[MAX_PACKETS];

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  function automatic bit stalled(int permille);
    return $urandom_range(999) < permille;
  endfunction

  // Stimulus file
  initial begin
    string dir;
    string path;
    int fd;
    row_t row;
    if (!$value$plusargs("outdir=%s", dir)) dir = ".";
    if (!$value$plusargs("in_stall=%d", in_stall_permille)) in_stall_permille = 300;
    if (!$value$plusargs("out_stall=%d", out_stall_permille)) out_stall_permille = 300;
    if (!$value$plusargs("flush_hold=%d", flush_hold)) flush_hold = 0;
    path = {dir, "/demap.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) fail({"cannot open ", path});
    while ($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d",
        row.re,
        row.im,
        row.sinr,
        row.nbpsc,
        row.stream,
        row.last,
        row.tag,
        row.llr[0],
        row.llr[1],
        row.llr[2],
        row.llr[3],
        row.llr[4],
        row.llr[5]
    ) == 13) begin
      rows.push_back(row);
    end
    $fclose(fd);
    if (rows.size() == 0) fail("empty stimulus file");
    $display("%0d subcarriers", rows.size());
  end

  // Driver, on the falling edge so that ready is settled
  int   accepted = 0;
  int   lost_count = 0;
  int   first_cycle = -1;
  logic in_reset = 1'b0;
  int   reset_at;
  int   resets = 0;

  task automatic offer(int index);
    symbol.valid = 1'b1;
    symbol.data.re = SOFT_W'(rows[index].re);
    symbol.data.im = SOFT_W'(rows[index].im);
    symbol.sinr = SINR_W'(rows[index].sinr);
    symbol.modulation = modulation_e'(rows[index].nbpsc);
    symbol.stream = STREAM_W'(rows[index].stream);
    symbol.subcarrier = SC_IDX_W'(index % NUM_DATA_SC);
    symbol.last = rows[index].last[0];
    symbol.tag = TAG_W'(rows[index].tag);
  endtask

  task automatic taken(int index);
    if (first_cycle < 0) first_cycle = cycles;
    accepted++;
    pending.push_back(index);
    flushed[rows[index].tag] = 1'b0;
  endtask

  // With +flush_hold=N every other tag is flushed halfway through its rows.
  // The output is held while the unit fills with that tag, the flush comes
  // with the input idle, and the output stays held for 9 to N cycles more,
  // so the flushed subcarriers are still inside long after the flush. Every
  // other flush lets the output go in the flush cycle itself. The rest of
  // the tag's rows are never sent, as the detector withdraws a flushed tag.
  task automatic flush_inside(inout int index);
    int tag;
    tag = rows[index].tag;
    hold_out = 1'b1;
    repeat (FILL_ROWS) begin
      @(negedge clk);
      #1;
      if (!symbol.ready || rows[index].tag != tag) break;
      offer(index);
      @(posedge clk);
      taken(index);
      index++;
      #1;
      symbol.valid = 1'b0;
    end
    @(negedge clk);
    symbol.valid = 1'b0;

    // Changes of the hold land between falling edges, where ready is set
    @(posedge clk);
    #1;
    hold_out = flushes % 2 == 1;
    @(negedge clk);
    pkt.flush_valid = 1'b1;
    pkt.flush_tag   = TAG_W'(tag);
    @(posedge clk);
    #1;
    hold_out = 1'b1;
    flushes++;
    @(negedge clk);
    pkt.flush_valid = 1'b0;
    repeat ($urandom_range(flush_hold, 9)) @(negedge clk);
    @(posedge clk);
    #1;
    hold_out = 1'b0;
    while (index < rows.size() && rows[index].tag == tag) index++;
  endtask

  initial begin
    int i;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    symbol.valid = 1'b0;
    pkt.flush_valid = 1'b0;
    pkt.param_valid = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    i = 0;
    while (i < rows.size()) begin
      if (flush_hold > 0 && i % TAG_ROWS == FLUSH_AT && (i / TAG_ROWS) % 2 == 1) begin
        flush_inside(i);
        continue;
      end
      @(negedge clk);
      while (stalled(
          in_stall_permille
      )) begin
        symbol.valid = 1'b0;
        symbol.data  = 'x;
        @(negedge clk);
      end
      offer(i);
      #1;
      while (!symbol.ready) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
      taken(i);
      i++;
      #1;
      symbol.valid = 1'b0;
    end
    driven = 1'b1;
  end

  // Reset in mid-traffic: the subcarriers inside the unit are lost, and the
  // driver offers the next one in the first cycle after reset
  initial begin
    if (reset_at > 0) begin
      repeat (reset_at) @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      resets++;
      lost_count = pending.size();
      pending.delete();
      rst_n = 1'b1;
    end
  end

  // Output side
  always @(negedge clk) begin
    llr.ready = !hold_out && !stalled(out_stall_permille);
  end

  always @(posedge clk) begin
    if (!rst_n && in_reset && llr.valid) fail("output valid during reset");
    in_reset <= !rst_n;
    if (rst_n && llr.valid && llr.ready) begin
      row_t expected;
      if (flushed[llr.tag])
        fail($sformatf(
             "subcarrier of tag %0d leaves %0d cycles after its flush",
             llr.tag,
             cycles - flush_cycle[llr.tag]
             ));
      if (pending.size() == 0) fail("output without an input inside");
      expected = rows[pending[0]];
      for (int k = 0; k < MAX_BPSC; k++) begin
        if (int'($signed(llr.data[k])) != expected.llr[k]) begin
          fail($sformatf(
               "subcarrier %0d element %0d: got %0d, expected %0d (re %0d im %0d sinr %0d bits %0d)",
               pending[0],
               k,
               $signed(
                   llr.data[k]
               ),
               expected.llr[k],
               expected.re,
               expected.im,
               expected.sinr,
               expected.nbpsc
               ));
        end
      end
      if (int'(llr.modulation) != expected.nbpsc || int'(llr.stream) != expected.stream ||
          int'(llr.last) != expected.last || int'(llr.tag) != expected.tag)
        fail($sformatf("subcarrier %0d: side information mismatch", pending[0]));
      void'(pending.pop_front());
      checked++;
    end

    // A flush drops what is inside of its tag, after any output in its cycle
    if (rst_n && pkt.flush_valid) begin
      int kept[$];
      foreach (pending[i]) begin
        if (rows[pending[i]].tag == int'(pkt.flush_tag)) dropped++;
        else kept.push_back(pending[i]);
      end
      pending = kept;
      flushed[pkt.flush_tag] = 1'b1;
      flush_cycle[pkt.flush_tag] = cycles;
    end

    // Done once every subcarrier sent has left or was dropped, and a few
    // quiet cycles show that nothing else comes out
    if (driven && pending.size() == 0) quiet++;
    else quiet = 0;
    if (quiet == QUIET_CYCLES) begin
      if (reset_at > 0 && resets == 0) fail("reset was not applied");
      if (flush_hold > 0 && (flushes == 0 || dropped == 0)) fail("no subcarrier was flushed");
      if (in_stall_permille == 0 && out_stall_permille == 0 && reset_at < 0 && flush_hold == 0 &&
          cycles - first_cycle > rows.size() + 8 + QUIET_CYCLES)
        fail($sformatf("%0d cycles for %0d subcarriers", cycles - first_cycle, rows.size()));
      $display("%0d subcarriers checked, %0d lost to reset, %0d dropped by %0d flushes", checked,
               lost_count, dropped, flushes);
      $display("TEST PASSED");
      $finish;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES)
      fail($sformatf("watchdog: %0d of %0d checked", checked, rows.size()));
  end

endmodule
