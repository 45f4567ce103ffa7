// Payload unit testbench: model stream bits with stalls, flushes and backpressure
module tb_payload #(
    parameter int NUM_STREAMS = 4
);
  import dvr_pkg::*;

  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int MAX_PKTS = 128;
  localparam int STALE_BITS = 3;
  localparam int DONE_W = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  dvr_bits_if bits[NUM_STREAMS] ();
  dvr_pkt_if pkt ();
  dvr_word_if words ();
  dvr_event_if #(.DATA_W(DONE_W)) done ();

  dvr_payload #(
      .NUM_STREAMS(NUM_STREAMS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .bits_in(bits),
      .pkt(pkt),
      .words(words),
      .done(done)
  );

  // Packets from the stimulus file
  int num_packets = 0;
  int pkt_tag[MAX_PKTS];
  int pkt_nss[MAX_PKTS];
  int pkt_mcs[MAX_PKTS];
  int pkt_length[MAX_PKTS];
  int pkt_seed[MAX_PKTS];
  int pkt_nsym[MAX_PKTS];
  int pkt_crc_ok[MAX_PKTS];
  int pkt_flush_at[MAX_PKTS];
  int pkt_stale[MAX_PKTS];
  int pkt_reset[MAX_PKTS];
  string pkt_bytes[MAX_PKTS];
  string pkt_stream[MAX_PKTS][MAX_STREAMS];

  int stall_permille;
  int ready_permille;
  int feed_go = -1;
  int dones_before = 0;
  int done_packet = 0;
  int dones = 0;
  int resets = 0;
  int flushed = -1;
  int feed_done[NUM_STREAMS];
  int flush_reached[NUM_STREAMS];
  int cycles = 0;
  bit loaded = 0;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  function automatic bit stalled(int permille);
    return $urandom_range(999) < permille;
  endfunction

  function automatic int byte_at(int p, int index);
    string text;
    int value;
    text  = pkt_bytes[p].substr(2 * index, 2 * index + 1);
    value = text.atohex();
    return value;
  endfunction

  initial begin
    string dir;
    string path;
    string word;
    int fd;
    if (!$value$plusargs("outdir=%s", dir)) dir = ".";
    if (!$value$plusargs("stall=%d", stall_permille)) stall_permille = 200;
    if (!$value$plusargs("ready=%d", ready_permille)) ready_permille = 700;
    path = {dir, "/payload.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) fail({"cannot open ", path});
    while ($fscanf(
        fd, "%s", word
    ) == 1) begin
      int p;
      if (word != "packet") fail({"unexpected word ", word});
      p = num_packets;
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d",
              pkt_tag[p],
              pkt_nss[p],
              pkt_mcs[p],
              pkt_length[p],
              pkt_seed[p],
              pkt_nsym[p],
              pkt_crc_ok[p],
              pkt_flush_at[p],
              pkt_stale[p],
              pkt_reset[p]
          ) != 10)
        fail("bad packet line");
      if ($fscanf(fd, "%s %s", word, pkt_bytes[p]) != 2 || word != "bytes") fail("bad bytes line");
      for (int s = 0; s < pkt_nss[p]; s++) begin
        if ($fscanf(fd, "%s %s", word, pkt_stream[p][s]) != 2 || word != "stream")
          fail("bad stream line");
      end
      if (pkt_nss[p] > NUM_STREAMS) fail("packet has more streams than the build");
      num_packets++;
    end
    $fclose(fd);
    if (num_packets == 0) fail("empty stimulus file");
    $display("%0d packets", num_packets);
    loaded = 1;
  end

  // Sequencer: parameters, feeding and flushes
  initial begin
    pkt.param_valid = 1'b0;
    pkt.flush_valid = 1'b0;
    pkt.param_tag = '0;
    pkt.flush_tag = '0;
    pkt.param = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait (loaded);
    for (int p = 0; p < num_packets; p++) begin
      // Parameters go out while the previous packet drains through the unit
      for (int s = 0; s < NUM_STREAMS; s++) wait (feed_done[s] >= p - 1);
      // Everything ahead of a reset must be out, because reset drops it
      if (pkt_reset[p] != 0) wait (dones >= dones_before);
      repeat (1 + $urandom_range(6)) @(negedge clk);
      pkt.param_valid = 1'b1;
      pkt.param_tag = TAG_W'(pkt_tag[p]);
      pkt.param = '0;
      pkt.param.length = LENGTH_W'(pkt_length[p]);
      pkt.param.mcs = 3'(pkt_mcs[p]);
      pkt.param.nss_m1 = STREAM_W'(pkt_nss[p] - 1);
      pkt.param.seed = SEED_W'(pkt_seed[p]);
      pkt.param.num_sym = SYM_W'(pkt_nsym[p]);
      pkt.param.num_ltf = 3'd1;
      @(negedge clk);
      pkt.param_valid = 1'b0;
      feed_go = p;
      if (pkt_flush_at[p] >= 0) begin
        for (int s = 0; s < pkt_nss[p]; s++) wait (flush_reached[s] >= p);
        repeat (1 + $urandom_range(8)) @(negedge clk);
        if (pkt_reset[p] != 0) begin
          // Reset in mid-packet, then stray bits and the next packet at once
          rst_n = 1'b0;
          repeat (3) @(negedge clk);
          rst_n = 1'b1;
          resets++;
        end else begin
          pkt.flush_valid = 1'b1;
          pkt.flush_tag   = TAG_W'(pkt_tag[p]);
          @(negedge clk);
          pkt.flush_valid = 1'b0;
        end
        flushed = p;
      end else begin
        dones_before++;
      end
    end
  end

  // One feeder per stream
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_feed
    initial begin
      feed_done[s] = -1;
      flush_reached[s] = -1;
      bits[s].valid = 1'b0;
      bits[s].data = 1'b0;
      bits[s].last = 1'b0;
      bits[s].tag = '0;
      wait (loaded);
      for (int p = 0; p < num_packets; p++) begin
        int count;
        wait (feed_go >= p);
        count = s < pkt_nss[p] ? pkt_stream[p][s].len() : 0;
        if (pkt_flush_at[p] >= 0 && count > 0) count = pkt_flush_at[p];
        for (int i = 0; i < count; i++) begin
          send(p, pkt_stream[p][s].getc(i) == "1", i == pkt_stream[p][s].len() - 1);
        end
        if (pkt_flush_at[p] >= 0) begin
          flush_reached[s] = p;
          wait (flushed >= p);
        end
        // Stray bits of a finished or flushed tag must be consumed and dropped
        if (pkt_stale[p] != 0 && s < pkt_nss[p]) begin
          for (int i = 0; i < STALE_BITS; i++) send(p, 1'b1, 1'b0);
        end
        feed_done[s] = p;
      end
    end

    task automatic send(int p, logic value, logic last);
      @(negedge clk);
      while (stalled(
          stall_permille
      )) begin
        bits[s].valid = 1'b0;
        @(negedge clk);
      end
      bits[s].valid = 1'b1;
      bits[s].data  = value;
      bits[s].last  = last;
      bits[s].tag   = TAG_W'(pkt_tag[p]);
      #1;
      while (!bits[s].ready) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
      #1;
      bits[s].valid = 1'b0;
    endtask
  end

  // Host side
  always @(negedge clk) words.ready = !stalled(1000 - ready_permille);

  // Outputs idle from the first reset edge on
  logic in_reset = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && in_reset && (words.valid || done.valid)) fail("output valid during reset");
    in_reset <= !rst_n;
  end

  // Word monitor
  int word_packet = 0;
  int word_offset = 0;
  int words_seen = 0;

  always @(posedge clk) begin
    if (rst_n && words.valid && words.ready) begin
      if (word_packet < num_packets && pkt_flush_at[word_packet] >= 0 &&
          int'(words.tag) != pkt_tag[word_packet]) begin
        word_packet++;
        word_offset = 0;
      end
      if (word_packet >= num_packets) fail("word after the last packet");
      if (int'(words.tag) != pkt_tag[word_packet])
        fail($sformatf(
             "packet %0d: word tag %0d, expected %0d", word_packet, words.tag, pkt_tag[word_packet]
             ));
      for (int b = 0; b < 4; b++) begin
        if (words.keep[b]) begin
          if (word_offset >= pkt_length[word_packet])
            fail($sformatf("packet %0d: byte %0d beyond LENGTH", word_packet, word_offset));
          if (int'(words.data[8*b+:8]) != byte_at(word_packet, word_offset))
            fail($sformatf(
                 "packet %0d byte %0d: got %02h, expected %02h",
                 word_packet,
                 word_offset,
                 words.data[8*b+:8],
                 byte_at(
                     word_packet, word_offset
                 )
                 ));
          word_offset++;
        end else if (b == 0 || (words.keep >> b) != '0) begin
          fail($sformatf("packet %0d: keep %b not contiguous", word_packet, words.keep));
        end
      end
      if (!words.last && words.keep != 4'hF) fail("partial word without last");
      if (words.last != (word_offset == pkt_length[word_packet]))
        fail($sformatf(
             "packet %0d: last %0d at byte %0d of %0d",
             word_packet,
             words.last,
             word_offset,
             pkt_length[word_packet]
             ));
      if (words.last && pkt_flush_at[word_packet] >= 0) fail("flushed packet completed");
      if (words.last) begin
        word_packet++;
        word_offset = 0;
      end
      words_seen++;
    end
  end

  // Done monitor and end of test

  always @(posedge clk) begin
    if (rst_n && done.valid) begin
      while (done_packet < num_packets && pkt_flush_at[done_packet] >= 0) done_packet++;
      if (done_packet >= num_packets) fail("done event without a packet");
      if (int'(done.tag) != pkt_tag[done_packet] ||
          int'(done.data[BYTES_W-1:0]) != pkt_length[done_packet] ||
          int'(done.data[BYTES_W]) != pkt_crc_ok[done_packet])
        fail($sformatf(
             "packet %0d: done tag %0d bytes %0d crc_ok %0d, expected %0d %0d %0d",
             done_packet,
             done.tag,
             done.data[BYTES_W-1:0],
             done.data[BYTES_W],
             pkt_tag[done_packet],
             pkt_length[done_packet],
             pkt_crc_ok[done_packet]
             ));
      done_packet++;
      dones++;
      while (done_packet < num_packets && pkt_flush_at[done_packet] >= 0) done_packet++;
      if (done_packet == num_packets) begin
        int planned;
        planned = 0;
        for (int p = 0; p < num_packets; p++) planned += pkt_reset[p];
        if (resets != planned) fail($sformatf("%0d resets applied, %0d planned", resets, planned));
        $display("%0d packets, %0d words, %0d done events checked", num_packets, words_seen, dones);
        $display("TEST PASSED");
        $finish;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES)
      fail($sformatf("watchdog: words of packet %0d, %0d done events", word_packet, dones));
  end

endmodule
