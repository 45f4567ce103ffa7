// Output buffer testbench: reservations, payload, out-of-order records and host stalls
module tb_outbuf;
  import dvr_pkg::*;
  import dvr_tb_pkg::*;

  localparam int BUF_WORDS = 2048;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int WRITE_TO_BEAT = 5;
  localparam int HISTORY = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Unit under test
  logic                reserve_valid = 1'b0;
  logic    [TAG_W-1:0] reserve_tag = '0;
  logic                space_ok;
  logic                record_valid = 1'b0;
  logic    [TAG_W-1:0] record_tag = '0;
  record_t             record = '0;
  logic    [     11:0] out_words;
  logic                m_axis_tvalid;
  logic                m_axis_tready = 1'b0;
  logic    [     31:0] m_axis_tdata;
  logic    [      3:0] m_axis_tkeep;
  logic                m_axis_tuser;
  logic                m_axis_tlast;

  dvr_word_if words ();
  dvr_event_if written ();

  dvr_outbuf dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .reserve_valid(reserve_valid),
      .reserve_tag  (reserve_tag),
      .space_ok     (space_ok),
      .words        (words),
      .record_valid (record_valid),
      .record_tag   (record_tag),
      .record       (record),
      .written      (written),
      .out_words    (out_words),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast)
  );

  dvr_watchdog #(.DEFAULT_CYCLES(WATCHDOG_CYCLES)) u_watchdog (.clk(clk));

  // One detected packet
  class outbuf_packet;
    int            seq;
    int            tag;
    int            length;
    byte           payload         [];
    bit     [31:0] words           [RECORD_WORDS];
    longint        record_due;
    bit            payload_done;
    bit            record_sent;
    bit            aborted;
    bit            record_arrived;
    // Set by the model when it closes the packet
    bit            model_written;
    bit            model_truncated;
    int            model_bytes;
    // Set from the stream
    bit            seen_truncated;
    int            seen_bytes;
  endclass

  typedef struct {
    bit        user;
    bit        last;
    bit [3:0]  keep;
    bit [31:0] data;
  } beat_t;

  dvr_random           rng;
  outbuf_packet        packets                 [          $];
  int                  tag_packet              [MAX_PACKETS];
  bit                  tag_busy                [MAX_PACKETS];
  longint              cycle = 0;
  bit                  reset_edge_seen = 0;

  // Scenario settings
  string               scenario;
  int                  host_permille = 1000;
  bit                  host_hold = 1'b0;
  int                  word_gap_permille = 0;
  int                  record_delay_max = 40;
  int                  payload_limit = 1 << 30;

  // Model state
  int                  model_free;
  int                  model_held;
  int                  model_order             [          $];
  bit                  model_truncating;
  int                  model_bytes;
  beat_t               expected                [          $];
  int                  written_tags            [          $];
  bit           [31:0] written_w0              [          $];
  longint              certain_writes = 0;
  longint              write_history           [    HISTORY];
  longint              pops = 0;
  longint              words_taken = 0;

  // Figures
  int                  lost_detections = 0;
  int                  truncated_packets = 0;
  int                  staged_ahead = 0;
  int                  ahead_of_payload = 0;
  int                  space_low_cycles = 0;
  int                  bubbles = 0;
  int                  run_cycles = 0;
  int                  run_beats = 0;
  int                  max_held = 0;

  // Stream parser
  byte                 stream_payload          [          $];
  bit           [31:0] stream_record           [          $];
  int                  stream_packet = 0;

  function automatic int popcount4(bit [3:0] value);
    return int'(value[0]) + int'(value[1]) + int'(value[2]) + int'(value[3]);
  endfunction

  function automatic void model_reset();
    model_free = BUF_WORDS;
    model_held = 0;
    model_order.delete();
    model_truncating = 0;
    model_bytes = 0;
    expected.delete();
    written_tags.delete();
    written_w0.delete();
    stream_payload.delete();
    stream_record.delete();
    certain_writes = pops;
    foreach (write_history[i]) write_history[i] = certain_writes;
  endfunction

  function automatic void push_beat(bit user, bit last, bit [3:0] keep, bit [31:0] data);
    beat_t b;
    b.user = user;
    b.last = last;
    b.keep = keep;
    b.data = data;
    expected.push_back(b);
    model_held++;
    if (!user) certain_writes++;
  endfunction

  // Reference model of the documented buffer rules, driven from the ports
  always @(posedge clk) begin
    int free_before;
    cycle++;
    if (!rst_n) begin
      // A synchronous reset takes effect at its first edge
      if (reset_edge_seen && m_axis_tvalid) test_fail("tvalid high during reset");
      reset_edge_seen = 1;
      model_reset();
    end else begin
      free_before = model_free;

      // Status outputs
      if (space_ok !== (free_before >= RECORD_WORDS))
        test_fail($sformatf("space_ok %0b with %0d free words", space_ok, free_before));
      if (int'(out_words) > model_held ||
          int'(out_words) < model_held - RECORD_WORDS * written_tags.size())
        test_fail($sformatf("out_words %0d, model holds %0d", out_words, model_held));
      if (!space_ok) space_low_cycles++;
      if (model_held > max_held) max_held = model_held;

      // Record written event, in the order the model closed the records
      if (written.valid) begin
        if (written_tags.size() == 0) test_fail("record written event with no record closed");
        if (int'(written.tag) != written_tags[0] || written.data !== written_w0[0])
          test_fail($sformatf(
                    "written event tag %0d data %h, expected tag %0d data %h",
                    written.tag,
                    written.data,
                    written_tags[0],
                    written_w0[0]
                    ));
        void'(written_tags.pop_front());
        certain_writes += RECORD_WORDS;
        void'(written_w0.pop_front());
        tag_busy[written.tag] = 0;
      end

      // Payload word taken
      if (words.valid && words.ready) begin
        bit in_flight;
        words_taken++;
        in_flight = 0;
        foreach (model_order[i]) if (model_order[i] == int'(words.tag)) in_flight = 1;
        if (model_order.size() > 0 && int'(words.tag) == model_order[0]) begin
          if (!model_truncating && free_before >= RECORD_WORDS + 1) begin
            push_beat(0, 0, words.keep, words.data);
            model_free--;
            model_bytes += popcount4(words.keep);
          end else begin
            model_truncating = 1;
          end
        end else if (in_flight) begin
          test_fail($sformatf("word of tag %0d taken ahead of tag %0d", words.tag, model_order[0]));
        end
      end

      // Reservation
      if (reserve_valid) begin
        model_order.push_back(int'(reserve_tag));
        model_free -= RECORD_WORDS;
        if (model_free < 0) test_fail("reservation beyond the buffer");
      end

      // Record arrival
      if (record_valid) packets[tag_packet[record_tag]].record_arrived = 1;

      // The head packet closes once its record has arrived and no word of it is
      // still offered
      while (model_order.size() > 0 && packets[tag_packet[model_order[0]]].record_arrived &&
             !(words.valid && !words.ready && int'(words.tag) == model_order[0])) begin
        outbuf_packet p;
        bit [31:0] w[RECORD_WORDS];
        p = packets[tag_packet[model_order[0]]];
        w = p.words;
        w[0][23] = model_truncating;
        w[3][12:0] = 13'(model_bytes);
        for (int i = 0; i < RECORD_WORDS; i++) push_beat(1, i == RECORD_WORDS - 1, 4'hF, w[i]);
        written_tags.push_back(model_order[0]);
        written_w0.push_back(w[0]);
        p.model_written = 1;
        p.model_truncated = model_truncating;
        p.model_bytes = model_bytes;
        if (model_truncating) truncated_packets++;
        void'(model_order.pop_front());
        model_truncating = 0;
        model_bytes = 0;
      end

      // Host beat
      if (m_axis_tvalid && m_axis_tready) begin
        beat_t b;
        if (expected.size() == 0) test_fail("beat with nothing expected");
        b = expected.pop_front();
        if (m_axis_tuser !== b.user || m_axis_tlast !== b.last || m_axis_tkeep !== b.keep ||
            m_axis_tdata !== b.data)
          test_fail($sformatf(
                    "beat %0d: got user %0b last %0b keep %h data %h, expected %0b %0b %h %h",
                    pops,
                    m_axis_tuser,
                    m_axis_tlast,
                    m_axis_tkeep,
                    m_axis_tdata,
                    b.user,
                    b.last,
                    b.keep,
                    b.data
                    ));
        model_held--;
        model_free++;
        pops++;
        parse_beat();
      end

      // Throughput: a word written long enough ago must be on the output
      if (m_axis_tready && !m_axis_tvalid &&
          write_history[int'(cycle - WRITE_TO_BEAT) % HISTORY] > pops)
        bubbles++;
      if (m_axis_tready && write_history[int'(cycle-WRITE_TO_BEAT)%HISTORY] > pops) begin
        run_cycles++;
        if (m_axis_tvalid) run_beats++;
      end
      reset_edge_seen = 0;
    end
    write_history[int'(cycle)%HISTORY] = certain_writes;
  end

  // Stream parser: rebuilds packets from the beats and checks them against what was sent
  function automatic void parse_beat();
    if (!m_axis_tuser) begin
      for (int b = 0; b < 4; b++)
      if (m_axis_tkeep[b]) stream_payload.push_back(m_axis_tdata[8*b+:8]);
      return;
    end
    stream_record.push_back(m_axis_tdata);
    if (!m_axis_tlast) return;
    begin
      outbuf_packet p;
      int bytes;
      if (stream_record.size() != RECORD_WORDS) test_fail("record without 8 words");
      if (stream_packet >= packets.size()) test_fail("more records than detections");
      p = packets[stream_packet];
      if (int'(stream_record[0][15:0]) != p.seq)
        test_fail($sformatf("record %0d carries sequence %0d", p.seq, stream_record[0][15:0]));
      for (int i = 0; i < RECORD_WORDS; i++) begin
        bit [31:0] mask = '1;
        if (i == 0) mask[23] = 1'b0;
        if (i == 3) mask[12:0] = '0;
        if ((stream_record[i] & mask) != (p.words[i] & mask))
          test_fail($sformatf(
                    "record %0d word %0d is %h, sent %h", p.seq, i, stream_record[i], p.words[i]));
      end
      bytes = int'(stream_record[3][12:0]);
      p.seen_truncated = stream_record[0][23];
      p.seen_bytes = bytes;
      if (bytes != stream_payload.size())
        test_fail(
            $sformatf(
            "record %0d counts %0d bytes, stream carried %0d", p.seq, bytes, stream_payload.size()
            ));
      if (bytes > p.length) test_fail($sformatf("record %0d has extra bytes", p.seq));
      if (!p.seen_truncated && bytes != p.length)
        test_fail($sformatf(
                  "record %0d not truncated but has %0d of %0d bytes", p.seq, bytes, p.length));
      if (p.seen_truncated && (bytes % 4) != 0)
        test_fail($sformatf("truncated record %0d ends in a partial word", p.seq));
      for (int i = 0; i < bytes; i++)
      if (stream_payload[i] != p.payload[i])
        test_fail($sformatf("record %0d payload byte %0d differs", p.seq, i));
      stream_payload.delete();
      stream_record.delete();
      stream_packet++;
    end
  endfunction

  // Host
  always @(negedge clk) begin
    if (host_hold) m_axis_tready = 1'b0;
    else m_axis_tready = rng.chance(host_permille);
  end

  function automatic int free_tag();
    int candidates[$];
    for (int t = 0; t < MAX_PACKETS; t++) if (!tag_busy[t]) candidates.push_back(t);
    if (candidates.size() == 0) return -1;
    return candidates[rng.range(0, candidates.size()-1)];
  endfunction

  function automatic int in_flight_count();
    int count = 0;
    foreach (tag_busy[t]) count += int'(tag_busy[t]);
    return count;
  endfunction

  function automatic outbuf_packet new_packet(int tag, int length, int cause);
    outbuf_packet p = new();
    p.seq = packets.size();
    p.tag = tag;
    // Packets that close early deliver whole words only
    p.aborted = (cause >= CAUSE_PREEMPTED);
    if (p.aborted) length = length - length % 4;
    p.length  = length;
    p.payload = new[length];
    foreach (p.payload[i]) p.payload[i] = byte'(rng.next());
    foreach (p.words[i]) p.words[i] = rng.next();
    p.words[0][15:0]  = 16'(p.seq);
    p.words[0][19:16] = 4'(cause);
    p.words[0][27:24] = '0;
    p.words[0][31:28] = RECORD_MARK;
    if (length == 0) p.record_due = cycle + rng.range(1, record_delay_max);
    else p.record_due = -1;
    tag_packet[tag] = p.seq;
    tag_busy[tag]   = 1;
    packets.push_back(p);
    return p;
  endfunction

  // Packet control stand-in: takes a detection if a tag and record space are free
  task automatic detect(int length, int cause, output bit taken);
    outbuf_packet p;
    int tag;
    taken = 0;
    tag   = free_tag();
    if (tag < 0 || !space_ok) begin
      lost_detections++;
      return;
    end
    p = new_packet(tag, length, cause);
    reserve_valid = 1'b1;
    reserve_tag = TAG_W'(tag);
    @(negedge clk);
    reserve_valid = 1'b0;
    taken = 1;
  endtask

  // Waits for a detection to be possible, then takes it
  task automatic detect_when_free(int length, int cause);
    bit taken;
    while (free_tag() < 0 || !space_ok) @(negedge clk);
    detect(length, cause, taken);
  endtask

  function automatic int random_length();
    case (rng.range(
        0, 9
    ))
      0, 1, 2: return rng.range(1, 16);
      3, 4, 5: return rng.range(17, 400);
      6, 7: return rng.range(401, 2000);
      default: return rng.range(2001, 4095);
    endcase
  endfunction

  function automatic int random_cause(int length);
    if (length == 0) return rng.range(1, 3);
    if (rng.chance(800)) return 0;
    return rng.range(4, 8);
  endfunction

  function automatic bit [35:0] payload_word(outbuf_packet p, int w);
    bit [31:0] data = '0;
    bit [ 3:0] keep = '0;
    for (int b = 0; b < 4; b++) begin
      if (4 * w + b < p.length) begin
        data[8*b+:8] = p.payload[4*w+b];
        keep[b] = 1'b1;
      end
    end
    return {keep, data};
  endfunction

  // Returns at the falling edge after the word on the input was taken
  task automatic wait_word_taken();
    longint taken_before = words_taken;
    forever begin
      @(negedge clk);
      if (words_taken != taken_before) break;
    end
  endtask

  // Payload source: packets in detection order, one word per cycle at most
  task automatic payload_source(int first_packet, int first_word);
    int next = first_packet;
    int word = first_word;
    words.valid = 1'b0;
    forever begin
      outbuf_packet p;
      int num_words;
      while (next >= packets.size() || next >= payload_limit) @(negedge clk);
      p = packets[next];
      num_words = (p.length + 3) / 4;
      for (int w = word; w < num_words; w++) begin
        bit [35:0] keep_data = payload_word(p, w);
        while (rng.chance(word_gap_permille)) @(negedge clk);
        words.valid = 1'b1;
        words.data  = keep_data[31:0];
        words.keep  = keep_data[35:32];
        words.last  = (w == num_words - 1);
        words.tag   = TAG_W'(p.tag);
        // An aborted packet's record closes while its last word is still offered
        if (p.aborted && w == num_words - 1) p.record_due = cycle;
        wait_word_taken();
        words.valid = 1'b0;
      end
      p.payload_done = 1;
      if (p.length > 0 && !p.aborted) p.record_due = cycle + rng.range(1, record_delay_max);
      next++;
      word = 0;
    end
  endtask

  // Record source: any record that is due, oldest first, one per cycle
  task automatic record_source();
    record_valid = 1'b0;
    forever begin
      int pick = -1;
      @(negedge clk);
      record_valid = 1'b0;
      foreach (packets[i]) begin
        if (pick < 0 && !packets[i].record_sent && packets[i].record_due >= 0 &&
            packets[i].record_due <= cycle)
          pick = i;
      end
      if (pick >= 0) begin
        outbuf_packet p = packets[pick];
        foreach (packets[i]) if (i < pick && !packets[i].record_sent) staged_ahead++;
        foreach (packets[i])
        if (i < pick && packets[i].length > 0 && !packets[i].payload_done) ahead_of_payload++;
        p.record_sent = 1;
        record_valid = 1'b1;
        record_tag = TAG_W'(p.tag);
        for (int i = 0; i < RECORD_WORDS; i++) record[32*i+:32] = p.words[i];
      end
    end
  endtask

  task automatic wait_drained(longint limit);
    longint start = cycle;
    while ((stream_packet < packets.size() || expected.size() != 0) && cycle - start < limit)
      @(negedge clk);
    if (stream_packet < packets.size())
      test_fail($sformatf("%0d of %0d records reached the host", stream_packet, packets.size()));
    repeat (10) @(negedge clk);
    if (out_words != 0 || !space_ok || model_free != BUF_WORDS)
      test_fail($sformatf("buffer not empty after drain: %0d words", out_words));
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic void clear_packets();
    packets.delete();
    foreach (tag_busy[t]) tag_busy[t] = 0;
    stream_packet = 0;
  endfunction

  // Scenarios
  task automatic run_random(int count);
    for (int i = 0; i < count; i++) begin
      int length = rng.chance(150) ? 0 : random_length();
      if (i % 20 == 0) begin
        host_permille = rng.chance(500) ? 1000 : rng.range(100, 900);
        word_gap_permille = rng.range(0, 875);
      end
      repeat (rng.range(0, 200)) @(negedge clk);
      detect_when_free(length, random_cause(length));
    end
  endtask

  // Short packets with no payload close while the packet ahead still streams
  task automatic run_order(int count);
    record_delay_max = 300;
    host_permille = 600;
    word_gap_permille = 500;
    for (int i = 0; i < count; i++) begin
      int length = (i % 3 == 1) ? 0 : rng.range(1, 600);
      repeat (rng.range(0, 20)) @(negedge clk);
      detect_when_free(length, random_cause(length));
    end
  endtask

  task automatic run_stall();
    int expected_bytes;
    host_hold = 1'b1;
    word_gap_permille = 0;
    record_delay_max = 5;
    payload_limit = 2;
    for (int i = 0; i < 3; i++) detect_when_free(4095, 0);
    while (!packets[1].model_written) @(negedge clk);
    // From the rule: everything but the three reservations and packet 0 is free,
    // and packet 1 writes until 8 free words are left
    expected_bytes = 4 * (BUF_WORDS - 3 * RECORD_WORDS - 1024 - RECORD_WORDS);
    if (!packets[0].model_written || packets[0].model_truncated)
      test_fail("packet 0 should fit the buffer");
    if (!packets[1].model_truncated || packets[1].model_bytes != expected_bytes)
      test_fail($sformatf(
                "packet 1: truncated %0b with %0d bytes, expected %0d",
                packets[1].model_truncated,
                packets[1].model_bytes,
                expected_bytes
                ));
    repeat (200) @(negedge clk);
    if (int'(out_words) != BUF_WORDS - 2 * RECORD_WORDS)
      test_fail($sformatf("%0d words held during the stall", out_words));
    host_hold = 1'b0;
    host_permille = 1000;
    word_gap_permille = 875;
    repeat (20) @(negedge clk);
    payload_limit = 1 << 30;
    detect_when_free(4095, 0);
    wait_drained(200_000);
    if (!packets[1].seen_truncated || packets[1].seen_bytes != expected_bytes)
      test_fail("truncated packet not flagged with its buffered bytes");
    if (packets[2].seen_truncated || packets[2].seen_bytes != 4095)
      test_fail("packet after the truncated one is not complete");
    if (packets[3].seen_truncated || packets[3].seen_bytes != 4095)
      test_fail("packet after the stall is not complete");
  endtask

  // 64-byte packets back to back against a 2 ms host stall
  task automatic run_burst(int stall_cycles, int period, int after);
    longint stall_end;
    int taken_in_stall;
    int lost_in_stall;
    int first_after;
    bit taken;
    host_hold = 1'b1;
    word_gap_permille = 0;
    record_delay_max = 20;
    stall_end = cycle + stall_cycles;
    while (cycle + period < stall_end) begin
      detect(64, 0, taken);
      repeat (period - int'(taken)) @(negedge clk);
    end
    taken_in_stall = packets.size();
    lost_in_stall  = lost_detections;
    while (cycle < stall_end) @(negedge clk);
    if (space_low_cycles == 0) test_fail("space_ok never went low during the stall");
    if (lost_in_stall == 0) test_fail("no detection was lost during the stall");
    if (model_held < BUF_WORDS - 2 * RECORD_WORDS)
      test_fail($sformatf("only %0d words held at the end of the stall", model_held));
    foreach (packets[i])
      if (!packets[i].model_written) test_fail($sformatf("record %0d missing", i));
    $display("stall: %0d packets taken, %0d detections lost, %0d words held", taken_in_stall,
             lost_in_stall, model_held);
    host_hold = 1'b0;
    host_permille = 1000;
    first_after = packets.size();
    for (int i = 0; i < after; i++) begin
      detect(64, 0, taken);
      repeat (period - int'(taken)) @(negedge clk);
    end
    wait_drained(100_000);
    for (int i = first_after; i < packets.size(); i++)
      if (packets[i].seen_truncated || packets[i].seen_bytes != 64)
        test_fail($sformatf("packet %0d after the stall is not complete", i));
    if (truncated_packets == 0) test_fail("no packet was truncated");
  endtask

  // Random traffic until the stream and the payload input are both busy
  task automatic run_until_busy();
    fork
      run_random(1000);
      begin
        repeat (rng.range(2000, 6000)) @(negedge clk);
        while (!(m_axis_tvalid && words.valid)) @(negedge clk);
      end
    join_any
  endtask

  // Traffic sources run until a reset or the end of the scenario
  task automatic with_sources(string which);
    fork
      payload_source(0, 0);
      record_source();
      begin
        case (which)
          "random": begin
            run_random(plusarg_int("packets", 150));
            wait_drained(2_000_000);
          end
          "order": begin
            run_order(plusarg_int("packets", 120));
            wait_drained(500_000);
          end
          "stall": run_stall();
          "burst": run_burst(120_000, plusarg_int("period", 240), 60);
          "reset": run_until_busy();
          default: test_fail({"unknown scenario ", which});
        endcase
      end
    join_any
    disable fork;
  endtask

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    rng = new(plusarg_int("seed", 7));
    foreach (tag_busy[t]) tag_busy[t] = 0;
    words.valid = 1'b0;
    words.data  = '0;
    words.keep  = '0;
    words.last  = 1'b0;
    words.tag   = '0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    with_sources(scenario);
    if (scenario == "reset") begin
      outbuf_packet p;
      longint taken_before;

      // Reset in mid-traffic with the host ready; the word on the input stays offered
      host_permille = 1000;
      reserve_valid = 1'b0;
      record_valid = 1'b0;
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      $display("reset after %0d packets, %0d beats", packets.size(), pops);
      clear_packets();
      rst_n = 1'b1;

      // First cycle after reset: host ready, a reservation, and a word of the reserved
      // tag that predates it, so it is taken at once and dropped
      p = new_packet(2, 9, 0);
      taken_before = words_taken;
      reserve_valid = 1'b1;
      reserve_tag = 2'd2;
      words.valid = 1'b1;
      words.data = 32'hDEAD_BEEF;
      words.keep = 4'hF;
      words.last = 1'b0;
      words.tag = 2'd2;
      #1;
      if (m_axis_tvalid || !space_ok || !words.ready)
        test_fail("first cycle after reset: tvalid high, space_ok low or word not taken");
      @(negedge clk);
      if (words_taken != taken_before + 1) test_fail("word of the first cycle not taken");
      reserve_valid = 1'b0;
      words.valid   = 1'b0;

      fork
        payload_source(0, 0);
        record_source();
        begin
          run_random(40);
          wait_drained(1_000_000);
        end
      join_any
      disable fork;
    end

    $display("packets %0d, truncated %0d, lost detections %0d", packets.size(), truncated_packets,
             lost_detections);
    $display("records sent ahead of an earlier record %0d, of an earlier payload %0d",
             staged_ahead, ahead_of_payload);
    $display("beats %0d, peak words %0d, cycles with space_ok low %0d", pops, max_held,
             space_low_cycles);
    $display("host ready with data waiting: %0d cycles, %0d beats, %0d bubbles", run_cycles,
             run_beats, bubbles);
    if (bubbles != 0) test_fail($sformatf("%0d cycles without a beat while data waited", bubbles));
    if (scenario == "order" && (staged_ahead == 0 || ahead_of_payload == 0))
      test_fail("no record closed ahead of an earlier packet");
    test_pass();
  end

endmodule
