// Host model and scoreboard against a stream source in the testbench
module tb_host;
  import dvr_pkg::*;
  import dvr_tb_pkg::*;

  localparam time HALF_PERIOD = 8333ps;
  localparam int RANDOM_PACKETS = 300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  logic tvalid = 1'b0;
  logic tready;
  logic [31:0] tdata = '0;
  logic [3:0] tkeep = '0;
  logic tuser = 1'b0;
  logic tlast = 1'b0;

  dvr_axis_host host (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(tvalid),
      .tready(tready),
      .tdata (tdata),
      .tkeep (tkeep),
      .tuser (tuser),
      .tlast (tlast)
  );

  dvr_watchdog #(.DEFAULT_CYCLES(400_000)) watchdog (.clk(clk));

  typedef struct {
    logic [31:0] data;
    logic [3:0]  keep;
    logic        user;
    logic        last;
  } beat_t;

  dvr_random source_random = new(32'h50C3_0001);
  int gap_permille = 300;
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("ERROR: %s", what);
    end
  endfunction

  // Stream source: holds every beat until it is taken, with random gaps
  task automatic send(beat_t beats[$]);
    foreach (beats[i]) begin
      while (source_random.chance(gap_permille)) @(negedge clk);
      tvalid = 1'b1;
      tdata  = beats[i].data;
      tkeep  = beats[i].keep;
      tuser  = beats[i].user;
      tlast  = beats[i].last;
      do @(posedge clk); while (!tready);
      @(negedge clk);
      tvalid = 1'b0;
      tdata  = 32'hDEAD_BEEF;
      tkeep  = 4'h0;
      tuser  = 1'b0;
      tlast  = 1'b0;
    end
  endtask

  function automatic void add_payload(ref beat_t beats[$], input byte unsigned payload[$]);
    for (int offset = 0; offset < payload.size(); offset += 4) begin
      beat_t beat;
      beat.data = '0;
      beat.keep = '0;
      for (int b = 0; b < 4 && offset + b < payload.size(); b++) begin
        beat.data[8*b+:8] = payload[offset+b];
        beat.keep[b] = 1'b1;
      end
      beat.user = 1'b0;
      beat.last = 1'b0;
      beats.push_back(beat);
    end
  endfunction

  function automatic void add_record(ref beat_t beats[$], input record_t record);
    for (int w = 0; w < RECORD_WORDS; w++) begin
      beat_t beat;
      beat.data = record[32*w+:32];
      beat.keep = 4'hF;
      beat.user = 1'b1;
      beat.last = w == RECORD_WORDS - 1;
      beats.push_back(beat);
    end
  endfunction

  function automatic record_t random_record(int seq, int bytes);
    record_t record;
    record.w0.mark = RECORD_MARK;
    record.w0.reserved = '0;
    record.w0.truncated = source_random.chance(500);
    record.w0.pay_crc_checked = source_random.chance(500);
    record.w0.pay_crc_ok = source_random.chance(500);
    record.w0.hdr_crc_ok = source_random.chance(500);
    record.w0.cause = cause_e'(source_random.range(0, 8));
    record.w0.seq = 16'(seq);
    record.det_time = source_random.next();
    record.header = {2'b00, 30'(source_random.next())};
    record.w3.data_syms = 16'(source_random.next());
    record.w3.reserved = '0;
    record.w3.bytes = BYTES_W'(bytes);
    for (int c = 0; c < MAX_CHAINS; c++) record.rssi[c] = 8'(source_random.next());
    for (int s = 0; s < MAX_STREAMS; s++) record.sinr[s] = 8'(source_random.next());
    record.cfo = source_random.next();
    record.w7.reserved = 1'b0;
    record.w7.gain = 7'(source_random.next());
    record.w7.slips = 8'(source_random.next());
    record.w7.sco = 16'(source_random.next());
    return record;
  endfunction

  // Decoded fields against the packed record they were built from
  function automatic void compare_record(dvr_record got, record_t sent, string label);
    check(
        got.seq == int'(sent.w0.seq) && got.cause == int'(sent.w0.cause) &&
          got.hdr_crc_ok == int'(sent.w0.hdr_crc_ok) && got.pay_crc_ok == int'(sent.w0.pay_crc_ok) &&
          got.pay_crc_checked == int'(sent.w0.pay_crc_checked) && got.truncated == int'(sent.w0.truncated) &&
          got.mark == int'(sent.w0.mark),
        {label, ": word 0 fields differ"});
    check(got.det_time == int'(sent.det_time), {label, ": detection time differs"});
    check(
        got.length == int'(sent.header[11:0]) && got.mcs == int'(sent.header[15:12]) &&
          got.nss == int'(sent.header[17:16]) + 1 && got.sgi == int'(sent.header[18]) &&
          got.bf == int'(sent.header[19]) && got.ldpc == int'(sent.header[20]) &&
          got.stbc == int'(sent.header[21]) && got.bw40 == int'(sent.header[22]) &&
          got.seed == int'(sent.header[29:23]),
        {label, ": header fields differ"});
    check(got.bytes == int'(sent.w3.bytes) && got.data_syms == int'(sent.w3.data_syms), {
          label, ": word 3 fields differ"});
    for (int c = 0; c < MAX_CHAINS; c++)
    check(got.rssi[c] == int'($signed(sent.rssi[c])), $sformatf("%s: RSSI %0d differs", label, c));
    for (int s = 0; s < MAX_STREAMS; s++)
    check(got.sinr[s] == int'(sent.sinr[s]), $sformatf("%s: SINR %0d differs", label, s));
    check(got.cfo == int'(sent.cfo), {label, ": CFO differs"});
    check(
        got.sco == int'(sent.w7.sco) && got.slips == int'(sent.w7.slips) && got.gain == int'(sent.w7.gain),
        {label, ": word 7 fields differ"});
  endfunction

  // Record that the scoreboard should accept for an expected packet
  function automatic record_t record_for(dvr_expect_packet want, int seq);
    record_t record;
    int dbps;
    record = '0;
    record.w0.mark = RECORD_MARK;
    record.w0.cause = cause_e'(want.cause);
    record.w0.hdr_crc_ok = want.hdr_crc_ok != 0;
    record.w0.pay_crc_ok = want.pay_crc_ok != 0;
    record.w0.pay_crc_checked = want.cause == 0;
    record.w0.seq = 16'(seq);
    record.det_time = 32'(CYCLES_PER_SAMPLE * want.start + 200);
    if (want.hdr_crc_ok != 0)
      record.header = {
        2'b00,
        7'(want.seed),
        3'b000,
        want.bf[0],
        want.sgi[0],
        2'(want.nss - 1),
        4'(want.mcs),
        12'(want.length)
      };
    else if (want.cause == 2) record.header = 32'h0ABC_DEF1;
    record.w3.bytes = BYTES_W'(want.payload.size());
    if (want.cause == 0) begin
      // N_SYM = ceil((8 LENGTH + 6 N_ss) / (N_ss N_DBPS))
      dbps = int'(MCS_TABLE[want.mcs].dbps);
      record.w3.data_syms = 16'((8 * want.length + 6 * want.nss + want.nss * dbps - 1) / (want.nss * dbps));
    end else if (want.cause > 3) begin
      record.w3.data_syms = 16'(source_random.range(0, 50));
    end
    for (int c = 0; c < MAX_CHAINS; c++) record.rssi[c] = 8'(want.rssi[c]);
    for (int s = 0; s < MAX_STREAMS; s++) record.sinr[s] = 8'(want.sinr[s]);
    record.cfo = want.cfo;
    record.w7.sco = 16'(want.sco);
    record.w7.gain = 7'(source_random.range(0, 127));
    return record;
  endfunction

  // Sends a malformed packet and checks that the parser flags it, then that a
  // good packet behind it comes through clean
  task automatic framing_case(string label, beat_t beats[$], int packets);
    dvr_packet packet;
    beat_t good[$];
    byte unsigned payload[$];
    record_t record;
    longint errors_before;

    errors_before = host.framing_errors;
    send(beats);
    repeat (4) @(negedge clk);
    for (int p = 0; p < packets; p++) begin
      check(host.packets.try_get(packet) != 0, {label, ": no packet handed over"});
      if (packet != null) check(packet.errors.size() > 0, {label, ": packet not flagged"});
    end
    check(host.framing_errors > errors_before, {label, ": no framing error counted"});
    check(host.packets.num() == 0, {label, ": more packets than expected"});

    payload = '{8'h11, 8'h22, 8'h33, 8'h44, 8'h55};
    record  = random_record(0, payload.size());
    add_payload(good, payload);
    add_record(good, record);
    errors_before = host.framing_errors;
    send(good);
    repeat (4) @(negedge clk);
    packet = null;
    void'(host.packets.try_get(packet));
    check(
        packet != null && packet.errors.size() == 0 && packet.payload == payload && packet.record != null,
        {label, ": parser did not recover"});
    if (packet != null && packet.record != null)
      compare_record(packet.record, record, {label, " recovery"});
    check(host.framing_errors == errors_before, {label, ": good packet flagged"});
  endtask

  // Random packets under random backpressure, checked as they arrive
  task automatic random_traffic();
    byte unsigned sent_payload[$][$];
    record_t sent_record[$];
    int received = 0;

    fork
      for (int p = 0; p < RANDOM_PACKETS; p++) begin
        beat_t beats[$];
        byte unsigned payload[$];
        record_t record;
        int length;
        length = source_random.range(1, 64);
        for (int b = 0; b < length; b++) payload.push_back(8'(source_random.next()));
        record = random_record(p, length);
        add_payload(beats, payload);
        add_record(beats, record);
        sent_payload.push_back(payload);
        sent_record.push_back(record);
        if (p % 50 == 25) host.stall(source_random.range(20, 200));
        send(beats);
      end
      while (received < RANDOM_PACKETS) begin
        dvr_packet packet;
        string label;
        host.packets.get(packet);
        label = $sformatf("packet %0d", received);
        check(packet.errors.size() == 0, {label, ": flagged"});
        check(packet.payload == sent_payload[received], {label, ": payload differs"});
        check(packet.record != null, {label, ": no record"});
        if (packet.record != null) compare_record(packet.record, sent_record[received], label);
        received++;
      end
    join
    $display("host: %0d random packets, %0d beats, %0d framing errors", received, host.beats,
             host.framing_errors);
  endtask

  // Packets built from expect.txt go through the scoreboard, first as given,
  // then with faults of which each must cost exactly one mismatch
  task automatic scoreboard_check(string path);
    dvr_expect_file expect_file = new();
    dvr_scoreboard scoreboard;
    string message;
    int expected_mismatches;

    message = expect_file.read(path);
    if (message != "") test_fail(message);
    check(expect_file.packets.size() == 40, $sformatf(
          "%0d packets read from expect.txt", expect_file.packets.size()));

    for (int round = 0; round < 2; round++) begin
      scoreboard = new(MAX_CHAINS, MAX_STREAMS);
      scoreboard.load(expect_file.packets);
      scoreboard.first_seq = 100;
      expected_mismatches  = 0;
      foreach (expect_file.packets[p]) begin
        dvr_expect_packet want;
        beat_t beats[$];
        byte unsigned payload[$];
        record_t record;
        dvr_packet packet;

        want = expect_file.packets[p];
        payload = want.payload;
        record = record_for(want, 100 + p);
        if (round == 1) begin
          case (p % 8)
            0:
            if (payload.size() > 0) begin
              payload[payload.size()-1] ^= 8'h01;
              expected_mismatches++;
            end
            1: begin
              record.cfo = record.cfo + scoreboard.cfo_tolerance(want.narrow != 0) + 1;
              expected_mismatches += want.hdr_crc_ok != 0;
            end
            2:
            record.rssi[0] = 8'(want.rssi[0] + scoreboard.rssi_tol * (want.rssi[0] == -128 ? 0 : 1));
            3: begin
              record.w0.cause = cause_e'((want.cause + 1) % 9);
              expected_mismatches++;
            end
            4: begin
              record.w0.seq = record.w0.seq + 1;
              expected_mismatches++;
            end
            5: begin
              record.w7.sco = record.w7.sco - 16'(scoreboard.sco_tol);
            end
            6: begin
              record.w0.truncated = 1'b1;
              expected_mismatches++;
            end
            default: begin
              record.det_time = record.det_time + 32'(scoreboard.det_late);
              expected_mismatches++;
            end
          endcase
        end
        add_payload(beats, payload);
        add_record(beats, record);
        send(beats);
        host.packets.get(packet);
        void'(scoreboard.check(packet));
      end
      void'(scoreboard.report($sformatf("scoreboard round %0d", round)));
      check(scoreboard.mismatches == expected_mismatches, $sformatf(
            "round %0d: %0d mismatches, expected %0d",
            round,
            scoreboard.mismatches,
            expected_mismatches
            ));
      check(scoreboard.received == expect_file.packets.size(), $sformatf(
            "round %0d: packets lost", round));
    end

    // One packet short
    scoreboard = new(MAX_CHAINS, MAX_STREAMS);
    scoreboard.load(expect_file.packets);
    check(scoreboard.report("scoreboard empty") == 1, "missing packets not counted");
  endtask

  initial begin
    beat_t beats[$];
    record_t record;
    byte unsigned payload[$];

    host.set_backpressure(600, 32'h0BAC_0001);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    random_traffic();

    // Framing faults
    host.report_errors = 0;
    payload = '{8'hA0, 8'hA1, 8'hA2, 8'hA3, 8'hA4, 8'hA5};
    record = random_record(0, payload.size());

    beats.delete();
    add_payload(beats, payload);
    add_record(beats, record);
    void'(beats.pop_back());
    beats[$].last = 1'b1;
    framing_case("record of 7 words", beats, 1);

    beats.delete();
    add_record(beats, record);
    beats = beats[0:3];
    beats[$].last = 1'b1;
    framing_case("tlast on record word 3", beats, 1);

    beats.delete();
    add_record(beats, record);
    beats[$].last = 1'b0;
    framing_case("no tlast on record word 7", beats, 1);

    beats.delete();
    add_payload(beats, payload);
    beats = beats[0:0];
    beats[0].last = 1'b1;
    framing_case("tlast on a payload beat", beats, 1);

    beats.delete();
    add_payload(beats, payload);
    add_record(beats, record);
    beats[4].keep = 4'h7;
    framing_case("record word with tkeep 0x7", beats, 1);

    beats.delete();
    add_payload(beats, payload);
    add_record(beats, record);
    beats[1].keep = 4'b0101;
    framing_case("payload tkeep 0x5", beats, 1);

    beats.delete();
    add_payload(beats, payload);
    add_record(beats, record);
    beats[0].keep = 4'b0011;
    framing_case("partial beat errors_before the last payload beat", beats, 1);

    beats.delete();
    add_record(beats, record);
    beats[$].last = 1'b0;
    beats.push_back(beats[0]);
    beats[$].last = 1'b1;
    framing_case("record of 9 words", beats, 2);

    beats.delete();
    add_payload(beats, payload);
    add_record(beats, record);
    beats.insert(3, beats[0]);
    framing_case("payload beat inside the record", beats, 1);
    host.report_errors = 1;

    scoreboard_check({outdir(), "/expect.txt"});

    $display("host: %0d checks, %0d errors", checks, errors);
    if (errors != 0) test_fail($sformatf("%0d host model errors", errors));
    test_pass();
  end

endmodule
