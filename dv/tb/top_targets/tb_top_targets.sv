// Target runs: plays model captures, logs every record and counts detections
module tb_top_targets
  import dvr_pkg::*;
  import dvr_tb_pkg::*;
#(
    parameter int NUM_CHAINS  = 4,
    parameter int NUM_STREAMS = 4
);

  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_CNT_DET = 12'h040;
  localparam logic [11:0] REG_CNT_RECORD = 12'h044;
  localparam logic [11:0] REG_CNT_LOST_DET = 12'h070;
  localparam int POLL_CYCLES = 500;
  localparam int DRAIN_CYCLES = 600_000;
  localparam int TAIL_CYCLES = 200;

  // A record counts for a packet when its detection lies from 16 samples
  // before the short training to the end of the long training
  localparam int DET_EARLY = 16;
  localparam int DET_LATE = STF_LEN + LTF_LEN;

  dvr_rx_harness #(
      .NUM_CHAINS     (NUM_CHAINS),
      .NUM_STREAMS    (NUM_STREAMS),
      .WATCHDOG_CYCLES(400_000_000)
  ) harness ();

  int sent_total = 0;
  int detected_total = 0;
  int false_total = 0;
  int records_total = 0;
  int problems = 0;

  function automatic void problem(string what);
    problems++;
    $display("PROBLEM %s", what);
  endfunction

  // Packet starts of one case, in samples of its capture
  function automatic void read_starts(string path, ref int starts[$]);
    int fd;
    string line;
    starts.delete();
    fd = $fopen(path, "r");
    if (fd == 0) test_fail({"cannot open ", path});
    while ($fgets(
        line, fd
    ) != 0) begin
      int start;
      int last;
      if ($sscanf(line, "packet %d %d", start, last) == 2) starts.push_back(start);
    end
    $fclose(fd);
  endfunction

  // Waits until nothing is on air, in flight, in the buffer or on the stream
  task automatic drain(string dir);
    logic [31:0] status;
    int waited;
    waited = 0;
    forever begin
      harness.apb.read(REG_STATUS, status);
      if (status[4:1] == 0 && status[27:16] == 0 && harness.host.current == null) break;
      if (waited >= DRAIN_CYCLES) begin
        problem(
            $sformatf(
            "%s: receiver still busy %0d cycles after the capture, STATUS %h", dir, waited, status
            ));
        break;
      end
      harness.wait_cycles(POLL_CYCLES);
      waited += POLL_CYCLES;
    end
    harness.wait_cycles(TAIL_CYCLES);
  endtask

  task automatic run_case(string dir, real sigma);
    dvr_wave wave = new();
    dvr_packet packet;
    string error;
    int starts[$];
    bit taken[$];
    int fd;
    int detected;
    int false_records;
    int records;
    longint play_offset;

    if (file_exists({dir, "/config.txt"})) harness.apb.apply_config({dir, "/config.txt"});
    error = wave.read({dir, "/wave.txt"});
    if (error != "") test_fail(error);
    if (wave.chains != NUM_CHAINS)
      test_fail($sformatf(
                "%s/wave.txt has %0d chains, the build has %0d", dir, wave.chains, NUM_CHAINS));
    read_starts({dir, "/sent.txt"}, starts);
    foreach (starts[i]) taken.push_back(0);

    harness.xcvr.idle_sigma = sigma;
    harness.xcvr.play(wave);
    play_offset = harness.xcvr.play_start_cycle - harness.reset_xcvr_cycle;
    drain(dir);

    // One line per packet of the stream, read by the target scripts
    fd = $fopen({dir, "/got.txt"}, "w");
    if (fd == 0) test_fail({"cannot write ", dir, "/got.txt"});
    detected = 0;
    false_records = 0;
    records = 0;
    while (harness.host.packets.try_get(
        packet
    ) > 0) begin
      longint det_sample;
      int owner;
      if (packet.record == null || packet.errors.size() != 0) begin
        problem(
            $sformatf(
            "%s: packet without a complete record, %0d framing errors", dir, packet.errors.size()));
        $fwrite(fd, "broken\n");
        continue;
      end
      if (packet.record.seq != (records_total & 32'hFFFF) || packet.record.mark != int'(RECORD_MARK))
        problem($sformatf(
                "%s: record %0d has sequence %0d and mark %h",
                dir,
                records_total,
                packet.record.seq,
                packet.record.mark
                ));
      records++;
      records_total++;

      det_sample = (longint'($unsigned(packet.record.det_time)) - play_offset) / CYCLES_PER_SAMPLE;
      owner = -1;
      foreach (starts[i]) begin
        if (!taken[i] && det_sample >= starts[i] - DET_EARLY && det_sample <= starts[i] + DET_LATE)
        begin
          owner = i;
          break;
        end
      end
      if (owner >= 0) begin
        taken[owner] = 1;
        detected++;
      end else begin
        false_records++;
      end

      $fwrite(fd, "record");
      foreach (packet.record.words[w]) $fwrite(fd, " %h", packet.record.words[w]);
      $fwrite(fd, " det %0d packet %0d bytes %0d ", det_sample, owner, packet.payload.size());
      foreach (packet.payload[b]) $fwrite(fd, "%h", packet.payload[b]);
      $fwrite(fd, "\n");
    end
    $fclose(fd);

    sent_total += starts.size();
    detected_total += detected;
    false_total += false_records;
    $display("case %s: %0d sent, %0d detected, %0d records, %0d false", dir, starts.size(),
             detected, records, false_records);
  endtask

  // Every detection must have been closed by exactly one record
  task automatic check_counters();
    logic [31:0] value;
    harness.apb.read(REG_CNT_DET, value);
    if (value != 32'(records_total))
      problem($sformatf("CNT_DET reads %0d, %0d records arrived", value, records_total));
    harness.apb.read(REG_CNT_RECORD, value);
    if (value != 32'(records_total))
      problem($sformatf("CNT_RECORD reads %0d, %0d records arrived", value, records_total));
    harness.apb.read(REG_CNT_LOST_DET, value);
    if (value != 0) problem($sformatf("CNT_LOST_DET reads %0d", value));
    if (harness.host.framing_errors != 0)
      problem($sformatf("%0d framing errors on the stream", harness.host.framing_errors));
  endtask

  initial begin
    string dir;
    int fd;
    string line;
    int count;
    int min_detected;
    int max_false;

    dir = outdir();
    min_detected = plusarg_int("min_detected", 0);
    max_false = plusarg_int("max_false", -1);
    harness.reset();

    fd = $fopen({dir, "/plan.txt"}, "r");
    if (fd == 0) test_fail({"cannot open ", dir, "/plan.txt"});
    count = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      string folder;
      int values[3];
      real sigma;
      if ($sscanf(line, "%s %d %d %d %f", folder, values[0], values[1], values[2], sigma) != 5)
        continue;
      count++;
      run_case({dir, "/", folder}, sigma);
    end
    $fclose(fd);
    if (count == 0) test_fail({dir, "/plan.txt lists no case"});
    check_counters();

    $display("targets: %0d cases, %0d sent, %0d detected, %0d records, %0d false", count,
             sent_total, detected_total, records_total, false_total);
    if (detected_total < min_detected)
      problem($sformatf(
              "%0d of %0d packets detected, at least %0d needed",
              detected_total,
              sent_total,
              min_detected
              ));
    if (max_false >= 0 && false_total > max_false)
      problem($sformatf("%0d false triggers, at most %0d allowed", false_total, max_false));
    if (problems != 0) test_fail($sformatf("%0d problems", problems));
    test_pass();
  end

endmodule
