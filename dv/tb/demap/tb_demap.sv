// Demapper testbench: file-driven subcarriers, random stalls on both sides
module tb_demap;
  import dvr_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  dvr_soft_if symbol ();
  dvr_llr_if llr ();

  dvr_demap dut (
      .clk(clk),
      .rst_n(rst_n),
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
  int checked = 0;
  int cycles = 0;
  int in_stall_permille;
  int out_stall_permille;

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

  initial begin
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    symbol.valid = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    foreach (rows[i]) begin
      @(negedge clk);
      while (stalled(
          in_stall_permille
      )) begin
        symbol.valid = 1'b0;
        symbol.data  = 'x;
        @(negedge clk);
      end
      symbol.valid = 1'b1;
      symbol.data.re = SOFT_W'(rows[i].re);
      symbol.data.im = SOFT_W'(rows[i].im);
      symbol.sinr = SINR_W'(rows[i].sinr);
      symbol.modulation = modulation_e'(rows[i].nbpsc);
      symbol.stream = STREAM_W'(rows[i].stream);
      symbol.subcarrier = SC_IDX_W'(i % NUM_DATA_SC);
      symbol.last = rows[i].last[0];
      symbol.tag = TAG_W'(rows[i].tag);
      #1;
      while (!symbol.ready) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
      if (first_cycle < 0) first_cycle = cycles;
      accepted++;
      #1;
      symbol.valid = 1'b0;
    end
  end

  // Reset in mid-traffic: the subcarriers inside the unit are lost, and the
  // driver offers the next one in the first cycle after reset
  initial begin
    if (reset_at > 0) begin
      repeat (reset_at) @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      resets++;
      lost_count = accepted - checked;
      checked = accepted;
      rst_n = 1'b1;
    end
  end

  // Output side
  always @(negedge clk) begin
    llr.ready = !stalled(out_stall_permille);
  end

  always @(posedge clk) begin
    if (!rst_n && in_reset && llr.valid) fail("output valid during reset");
    in_reset <= !rst_n;
    if (rst_n && llr.valid && llr.ready) begin
      row_t expected;
      if (checked >= rows.size()) fail("more outputs than inputs");
      if (checked >= accepted) fail("output before its input");
      expected = rows[checked];
      for (int k = 0; k < MAX_BPSC; k++) begin
        if (int'($signed(llr.data[k])) != expected.llr[k]) begin
          fail($sformatf(
               "subcarrier %0d element %0d: got %0d, expected %0d (re %0d im %0d sinr %0d bits %0d)",
               checked,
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
        fail($sformatf("subcarrier %0d: side information mismatch", checked));
      checked++;
      if (checked == rows.size()) begin
        if (reset_at > 0 && resets == 0) fail("reset was not applied");
        if (in_stall_permille == 0 && out_stall_permille == 0 && reset_at < 0 &&
            cycles - first_cycle > rows.size() + 8)
          fail($sformatf("%0d cycles for %0d subcarriers", cycles - first_cycle, rows.size()));
        $display("%0d subcarriers checked, %0d lost to reset", checked - lost_count, lost_count);
        $display("TEST PASSED");
        $finish;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES)
      fail($sformatf("watchdog: %0d of %0d checked", checked, rows.size()));
  end

endmodule
