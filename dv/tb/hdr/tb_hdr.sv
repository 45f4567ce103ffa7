// Header unit testbench: model headers bit by bit with stalls and flushes
module tb_hdr #(
    parameter int NUM_STREAMS = 4
);
  import dvr_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  dvr_bits_if bits ();
  dvr_pkt_if pkt ();
  dvr_event_if #(.DATA_W($bits(hdr_result_t))) result ();
  logic [MAX_CHAINS-1:0] chain_mask;
  logic [SYM_W-1:0] num_sym;
  logic [2:0] num_ltf;

  dvr_hdr #(
      .NUM_STREAMS(NUM_STREAMS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .bits_in(bits),
      .pkt(pkt),
      .chain_mask(chain_mask),
      .result(result),
      .num_sym(num_sym),
      .num_ltf(num_ltf)
  );

  typedef struct {
    logic [47:0] bits;
    int mask;
    int tag;
    int flush_at;
    int flush_tag;
    int expect_result;
    logic [31:0] word;
    int crc_ok;
    int supported;
    int nsym;
    int nltf;
  } case_t;

  case_t cases[$];
  case_t pending[$];
  int results = 0;
  int expected_results = 0;
  int cycles = 0;
  int stall_permille;
  int reset_at;
  int resets = 0;
  logic in_header = 1'b0;
  logic reset_pending = 1'b0;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  function automatic bit stalled(int permille);
    return $urandom_range(999) < permille;
  endfunction

  initial begin
    string dir;
    string path;
    int fd;
    case_t entry;
    if (!$value$plusargs("outdir=%s", dir)) dir = ".";
    if (!$value$plusargs("stall=%d", stall_permille)) stall_permille = 300;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    path = {dir, "/hdr.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) fail({"cannot open ", path});
    while ($fscanf(
        fd,
        "%h %d %d %d %d %d %h %d %d %d %d",
        entry.bits,
        entry.mask,
        entry.tag,
        entry.flush_at,
        entry.flush_tag,
        entry.expect_result,
        entry.word,
        entry.crc_ok,
        entry.supported,
        entry.nsym,
        entry.nltf
    ) == 11) begin
      cases.push_back(entry);
      if (entry.expect_result != 0) expected_results++;
    end
    $fclose(fd);
    if (cases.size() == 0) fail("empty stimulus file");
    $display("%0d headers, %0d results expected", cases.size(), expected_results);
  end

  // Driver, on the falling edge so that ready is settled
  initial begin
    bits.valid = 1'b0;
    bits.data = 1'b0;
    bits.last = 1'b0;
    bits.tag = '0;
    pkt.param_valid = 1'b0;
    pkt.flush_valid = 1'b0;
    pkt.flush_tag = '0;
    chain_mask = '1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    foreach (cases[n]) begin
      chain_mask = MAX_CHAINS'(cases[n].mask);
      if (cases[n].expect_result != 0) pending.push_back(cases[n]);
      in_header = 1'b1;
      for (int i = 0; i < HDR_BITS; i++) begin
        while (stalled(
            stall_permille
        )) begin
          bits.valid = 1'b0;
          @(negedge clk);
        end
        bits.valid = 1'b1;
        bits.data  = cases[n].bits[i];
        bits.last  = i == HDR_BITS - 1;
        bits.tag   = TAG_W'(cases[n].tag);
        #1;
        while (!bits.ready && !reset_pending) begin
          @(negedge clk);
          #1;
        end
        // A reset drops the header in progress, so the rest of it is not sent
        if (reset_pending) begin
          reset_pending = 1'b0;
          bits.valid = 1'b0;
          break;
        end
        pkt.flush_valid = i == cases[n].flush_at;
        pkt.flush_tag   = TAG_W'(cases[n].flush_tag);
        @(negedge clk);
        pkt.flush_valid = 1'b0;
        bits.valid = 1'b0;
        if (i == cases[n].flush_at && cases[n].flush_tag == cases[n].tag) break;
      end
      in_header = 1'b0;
      // Keep the mask until the result is out
      while (!bits.ready) @(negedge clk);
      repeat (2) @(negedge clk);
    end
    repeat (50) @(negedge clk);
    if (results != expected_results)
      fail($sformatf("%0d results, expected %0d", results, expected_results));
    if (reset_at > 0 && resets == 0) fail("reset was not applied");
    $display("%0d results checked", results);
    $display("TEST PASSED");
    $finish;
  end

  // Reset in mid-traffic: results still to come are lost
  initial begin
    if (reset_at > 0) begin
      repeat (reset_at) @(negedge clk);
      rst_n = 1'b0;
      expected_results -= pending.size();
      pending.delete();
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      reset_pending = in_header;
      resets++;
      if (in_header) $display("reset released, header in progress dropped");
      else $display("reset released between headers");
    end
  end

  logic in_reset = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && in_reset && result.valid) fail("result during reset");
    in_reset <= !rst_n;
  end

  // Result monitor
  always @(posedge clk) begin
    if (rst_n && result.valid) begin
      case_t expected;
      hdr_result_t got;
      got = hdr_result_t'(result.data);
      if (pending.size() == 0) fail("result without a header");
      expected = pending.pop_front();
      if (got.fields != hdr_fields_t'(expected.word[29:0]))
        fail($sformatf(
             "result %0d: fields %h, expected %h", results, got.fields, expected.word[29:0]));
      if (int'(got.crc_ok) != expected.crc_ok)
        fail($sformatf("result %0d: crc_ok %0d, expected %0d", results, got.crc_ok, expected.crc_ok
             ));
      if (int'(got.supported) != expected.supported)
        fail($sformatf(
             "result %0d (%h, mask %0d): supported %0d, expected %0d",
             results,
             expected.word,
             expected.mask,
             got.supported,
             expected.supported
             ));
      if (int'(result.tag) != expected.tag)
        fail($sformatf("result %0d: tag %0d, expected %0d", results, result.tag, expected.tag));
      if (expected.nsym >= 0 && int'(num_sym) != expected.nsym)
        fail($sformatf(
             "result %0d (%h): num_sym %0d, expected %0d",
             results,
             expected.word,
             num_sym,
             expected.nsym
             ));
      if (int'(num_ltf) != expected.nltf)
        fail($sformatf("result %0d: num_ltf %0d, expected %0d", results, num_ltf, expected.nltf));
      results++;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) fail($sformatf("watchdog: %0d results", results));
  end

endmodule
