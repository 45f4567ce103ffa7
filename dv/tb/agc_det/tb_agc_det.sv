// AGC and detection bench: model waveforms through the library transceiver, checked against gen.py
module tb_agc_det;
  import dvr_pkg::*;
  import dvr_tb_pkg::*;

  parameter int NUM_CHAINS = 4;

  localparam time HALF_PERIOD = 8333ps;
  localparam int WATCHDOG_CYCLES = 4_000_000;

  // Coarse boundary tolerance against the true end of the short training
  localparam int COARSE_EARLY = 8;
  localparam int COARSE_LATE = 8;


  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  cfg_t cfg;
  logic room = 1'b1;
  logic acq_timeout = 1'b0;
  logic close_air = 1'b0;
  logic end_air = 1'b0;
  logic left_air = 1'b0;
  logic close_done;
  logic air_done;
  logic [GAIN_W-1:0] rf_gain;
  logic det_valid;
  logic [31:0] det_index;
  logic det_preempt;
  logic [GAIN_W-1:0] det_gain;
  logic [MAX_CHAINS-1:0][7:0] det_rssi;
  logic coarse_valid;
  logic [31:0] coarse_index;
  logic signed [31:0] coarse_corr_re;
  logic signed [31:0] coarse_corr_im;
  logic lost_det;
  logic long_plateau;
  logic signal_loss;
  logic tail_active;
  logic air_quiet;
  logic dc_restart = 1'b0;

  logic [NUM_CHAINS-1:0] adc_valid;
  logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_i;
  logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_q;

  dvr_raw_if #(.NUM_CHAINS(NUM_CHAINS)) raw ();

  dvr_xcvr_model #(
      .NUM_CHAINS(NUM_CHAINS)
  ) xcvr (
      .clk      (clk),
      .adc_valid(adc_valid),
      .adc_i    (adc_i),
      .adc_q    (adc_q),
      .rf_gain  (rf_gain)
  );

  // The transceiver strobes all chains together
  assign raw.valid = adc_valid[0];

  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain
    assign raw.data[c].re = adc_i[c];
    assign raw.data[c].im = adc_q[c];
  end

  // Clip flag of the captured codes, as the front end gives it. The bench
  // has no DC removal, so the front end's estimates count as settled.
  always_comb begin
    raw.clip = 1'b0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (cfg.chain_mask[c] && full_scale(adc_i[c], adc_q[c])) raw.clip = 1'b1;
    end
  end

  assign raw.dc_settled = 1'b1;

  dvr_agc_det #(
      .NUM_CHAINS(NUM_CHAINS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .raw_in        (raw),
      .room          (room),
      .acq_timeout   (acq_timeout),
      .air_done      (air_done),
      .air_left      (left_air),
      .boundary_valid(1'b0),
      .dc_restart    (dc_restart),
      .rf_gain       (rf_gain),
      .det_valid     (det_valid),
      .det_index     (det_index),
      .det_preempt   (det_preempt),
      .det_gain      (det_gain),
      .det_rssi      (det_rssi),
      .coarse_valid  (coarse_valid),
      .coarse_index  (coarse_index),
      .coarse_corr_re(coarse_corr_re),
      .coarse_corr_im(coarse_corr_im),
      .lost_det      (lost_det),
      .long_plateau  (long_plateau),
      .signal_loss   (signal_loss),
      .tail_active   (tail_active),
      .air_quiet     (air_quiet)
  );

  dvr_watchdog #(.DEFAULT_CYCLES(WATCHDOG_CYCLES)) watchdog (.clk(clk));

  // Expected values
  int chains;
  int timeout;
  int level_tolerance;
  int want_detections;
  int want_long;
  int want_lost;
  int num_packets;
  int packet_start[$];
  int packet_end[$];
  int packet_gain[$];
  int packet_rssi[$][MAX_CHAINS];
  int packet_steps[$][$];
  dvr_wave wave = new();

  task automatic load();
    int fd;
    int count;
    string error;
    fd = $fopen({outdir(), "/expect.txt"}, "r");
    if (fd == 0) test_fail("expect.txt missing");
    void'($fscanf(fd, "chains %d\n", chains));
    void'($fscanf(fd, "timeout %d\n", timeout));
    void'($fscanf(fd, "tolerance %d\n", level_tolerance));
    void'($fscanf(fd, "detections %d\n", want_detections));
    void'($fscanf(fd, "long %d\n", want_long));
    void'($fscanf(fd, "lost %d\n", want_lost));
    void'($fscanf(fd, "packets %d\n", num_packets));
    for (int p = 0; p < num_packets; p++) begin
      int start, stop, gain;
      int rssi[MAX_CHAINS];
      int steps[$];
      void'($fscanf(
          fd, "packet %d %d %d %d %d %d %d\n", start, stop, gain, rssi[0], rssi[1], rssi[2], rssi[3]
      ));
      void'($fscanf(fd, "steps %d\n", count));
      for (int s = 0; s < count; s++) begin
        int value;
        void'($fscanf(fd, "step %d\n", value));
        steps.push_back(value);
      end
      packet_start.push_back(start);
      packet_end.push_back(stop);
      packet_gain.push_back(gain);
      packet_rssi.push_back(rssi);
      packet_steps.push_back(steps);
    end
    begin
      string line;
      int status;
      int value;
      status = $fgets(line, fd);
      while (status != 0) begin
        void'($sscanf(line, "close %d", close_at));
        void'($sscanf(line, "withhold %d %d", withheld, withhold_until));
        void'($sscanf(line, "hold %d %d %d", hold_gain, hold_tolerance, hold_changes));
        void'($sscanf(line, "restart %s %d", restart_kind, restart_at));
        void'($sscanf(line, "force %d", force_at));
        if ($sscanf(line, "expire %d", value) == 1) expire[value] = 1'b1;
        if ($sscanf(line, "late %d", value) == 1) late[value] = 1'b1;
        void'($sscanf(line, "plateau %d", plateau));
        status = $fgets(line, fd);
      end
    end
    $fclose(fd);

    error = wave.read({outdir(), "/wave.txt"});
    if (error != "") test_fail(error);
    if (chains != NUM_CHAINS || wave.chains != NUM_CHAINS)
      test_fail($sformatf("stimulus has %0d chains, build %0d", wave.chains, NUM_CHAINS));
  endtask

  // Wave sample of every set the unit counts: the unit numbers the sets it
  // sees from reset, and the wave starts some sets later
  int sets_seen = 0;
  int wave_first = -1;
  int sent = 0;

  function automatic int wave_sample(int index);
    return index - wave_first;
  endfunction

  // Observed events, in wave samples
  int det_at[$];
  int det_gains[$];
  logic [MAX_CHAINS-1:0][7:0] det_rssis[$];
  int coarse_at[$];
  int coarse_after[$];
  int gain_changes[$];
  int gain_change_det[$];
  int long_count = 0;
  int lost_count = 0;
  int timeout_due = -1;
  int done_due = -1;
  bit done_left = 1'b0;

  // Early close by packet control, and the tail it must leave until the packet ends
  int close_at = -1;

  // Packet whose detection finds no record space, which packet control
  // withholds until the set given, the sets at which a packet left the air at
  // its end, and the tails seen as first and last set
  int withheld = -1;
  int withhold_until = -1;
  int lost_at[$];
  int leave_at[$];
  int tail_rise[$];
  int tail_fall[$];
  logic tail_last_seen = 1'b0;

  // A continuous signal that clips at the search gain: the gain it holds and
  // the most changes allowed over the capture
  int hold_gain = -1;
  int hold_tolerance = 0;
  int hold_changes = 0;
  int tail_first = -1;
  int tail_last = -1;

  // A restart of the search in the body of the packet: its kind, the set it is
  // due at and the set it came at, and the detections after it
  string restart_kind = "";
  int restart_at = -1;
  int restart_sent = -1;
  int restart_count = -1;
  int restart_detections = 0;

  // Packets whose acquisition times out while the body goes on, packets taken
  // late in their short training, and the DET.PLATEAU of the run
  bit expire[int];
  bit late[int];
  int plateau = 32;

  // A detection on noise, forced by DET.THRESHOLD 0 from this set on until
  // the detection
  int force_at = -1;
  bit forced = 1'b0;
  logic [GAIN_W-1:0] last_gain = 7'd64;
  logic det_last = 1'b0;

  function automatic int packet_of(int sample);
    for (int p = 0; p < num_packets; p++) begin
      if (sample >= packet_start[p] && sample < packet_start[p] + STF_LEN) return p;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (raw.valid) begin
        if (wave_first < 0 && xcvr.playing && xcvr.play_index == 0) wave_first = sets_seen;
        sets_seen++;
        if (wave_first >= 0) sent = sets_seen - wave_first;
      end
      if (det_valid && restart_sent >= 0) restart_detections++;
      if (det_valid) begin
        int p;
        int at;
        at = wave_sample(int'(det_index));
        det_at.push_back(at);
        det_gains.push_back(int'(det_gain));
        det_rssis.push_back(det_rssi);
        p = packet_of(at);
        if (p < 0 || expire.exists(p)) begin
          timeout_due = at + timeout;
        end else begin
          done_due  = (close_at >= 0) ? close_at : packet_end[p];
          done_left = close_at < 0;
        end
        $display("detection at %0d gain %0d preempt %0d packet %0d", at, det_gain, det_preempt, p);
      end
      if (coarse_valid) begin
        coarse_at.push_back(wave_sample(int'(coarse_index)));
        coarse_after.push_back(det_at.size() - 1);
        $display("coarse boundary %0d", wave_sample(int'(coarse_index)));
      end
      if (tail_active && tail_first < 0) tail_first = sent;
      if (tail_active) tail_last = sent;
      if (long_plateau) long_count++;
      if (lost_det) begin
        lost_count++;
        lost_at.push_back(sent);
        $display("lost detection at set %0d", sent);
      end
      if (tail_active && !tail_last_seen) tail_rise.push_back(sent);
      if (left_air && control_on_air) leave_at.push_back(sent);
      if (!tail_active && tail_last_seen) tail_fall.push_back(sent);
      tail_last_seen <= tail_active;
      det_last <= det_valid;
      if (rf_gain != last_gain && !det_last) begin
        gain_changes.push_back(int'(rf_gain));
        gain_change_det.push_back(det_at.size());
        $display("gain %0d at set %0d", rf_gain, sent);
      end
      last_gain <= rf_gain;
    end
  end

  // Packet control stand-in: a timeout or the end of the packet in the cycle
  // after the set. Like packet control, it puts every detection on air, and the
  // closes of the race runs and the restart of the search raise air_done one
  // cycle after they close the packet on air. Only a packet that leaves the
  // air at its end raises air_left with air_done. The early close of the tail
  // runs comes on the same path and leaves it low.
  bit   timeout_now = 1'b0;
  bit   done_now = 1'b0;
  bit   left_now = 1'b0;
  bit   restart_now = 1'b0;
  logic control_on_air;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      control_on_air <= 1'b0;
      close_done <= 1'b0;
    end else begin
      close_done <= control_on_air && (close_air || restart_now);
      if (det_valid) control_on_air <= 1'b1;
      else if (acq_timeout || end_air || close_air || restart_now) control_on_air <= 1'b0;
    end
  end

  assign air_done = end_air || close_done;

  // A detection while a packet is on air must preempt it, and the gain stays
  // where the detection set it until the packet closes
  logic [GAIN_W-1:0] locked_gain;

  always @(posedge clk) begin
    if (rst_n) begin
      if (det_valid && control_on_air && !det_preempt)
        test_fail("detection without preempt while a packet is on air");
      if (control_on_air && !det_last && rf_gain != locked_gain)
        test_fail($sformatf(
                  "gain %0d while the packet on air is locked at %0d", rf_gain, locked_gain));
      if (det_valid) locked_gain <= det_gain;
    end
  end

  // Writes of the packet fields once the first packet is on air, with +live_pkt=N.
  // Its monitors keep the values it was detected with.
  int live_pkt = -1;
  bit live_written = 1'b0;

  initial live_pkt = plusarg_int("live_pkt", -1);

  always @(negedge clk) begin
    if (live_pkt >= 0 && !live_written && det_at.size() > 0) begin
      cfg.preempt_margin = 8'(live_pkt);
      cfg.loss_threshold = 8'(live_pkt);
      cfg.loss_time = 8'(live_pkt);
      live_written = 1'b1;
      $display("packet fields written to %0d after the first detection", live_pkt);
    end
  end

  // Race runs: the packet on air closes, or the search restarts, a given
  // number of cycles after the decision on a preempting plateau. A close by
  // air_done is placed by the cycle of its strobe.
  string race_kind = "";
  int race_delay = 0;
  int race_count = -1;
  bit race_done = 1'b0;

  initial begin
    void'($value$plusargs("race=%s", race_kind));
    race_delay = plusarg_int("race_delay", 0);
  end

  always @(posedge clk) begin
    if (rst_n && raw.valid && wave_first >= 0) begin
      if (sent - 1 == timeout_due) begin
        timeout_now = 1'b1;
        timeout_due = -1;
      end
      if (sent - 1 == done_due) begin
        done_now = 1'b1;
        left_now = done_left;
        done_due = -1;
      end
    end
  end

  always @(negedge clk) begin
    room = !(withhold_until >= 0 && (wave_first < 0 || sent <= withhold_until));
    acq_timeout = timeout_now;
    end_air = done_now;
    left_air = done_now && left_now;
    close_air = 1'b0;
    restart_now = 1'b0;
    timeout_now = 1'b0;
    done_now = 1'b0;
    left_now = 1'b0;

    // Restarts: a disable for 30 cycles, a mask change to the lower half of
    // the chains, or NARROW set and cleared 3 cycles later. The bench has no
    // decimator, so narrow mode would not change the noise as the front end
    // does, and the case leaves it at once.
    if (restart_at >= 0 && restart_sent < 0 && wave_first >= 0 && sent >= restart_at) begin
      restart_sent  = sent;
      restart_count = 0;
      restart_now   = 1'b1;
      $display("%s restart at set %0d", restart_kind, sent);
      case (restart_kind)
        "enable": cfg.enable = 1'b0;
        "mask": cfg.chain_mask = MAX_CHAINS'((1 << (NUM_CHAINS / 2)) - 1);
        "narrow": cfg.narrow = 1'b1;
        default: test_fail({"unknown restart ", restart_kind});
      endcase
    end else if (restart_count >= 0) begin
      restart_count++;
      if (restart_kind == "narrow" && restart_count == 3) begin
        cfg.narrow  = 1'b0;
        restart_now = 1'b1;
      end
      if (restart_kind == "enable" && restart_count == 30) cfg.enable = 1'b1;
    end

    if (force_at >= 0 && !forced && wave_first >= 0 && sent >= force_at) begin
      cfg.det_threshold = 8'h00;
      forced = 1'b1;
    end
    if (forced && det_at.size() > 0) cfg.det_threshold = 8'h80;

    if (race_kind != "" && !race_done && race_count < 0 && dut.held && room && dut.on_air) begin
      race_count = 0;
      $display("preempting decision at set %0d, %s %0d cycles later", sent, race_kind, race_delay);
    end
    if (race_count >= 0) begin
      case (race_kind)
        "timeout": if (race_count == race_delay) acq_timeout = 1'b1;
        "done": if (race_count == race_delay - 1) close_air = 1'b1;
        "mode":
        if (race_count == race_delay) begin
          cfg.narrow  = !cfg.narrow;
          restart_now = 1'b1;
        end
        default: test_fail({"unknown race ", race_kind});
      endcase
      if (race_count == race_delay) begin
        race_count = -1;
        race_done  = 1'b1;
      end else begin
        race_count++;
      end
    end
  end

  // Per-set trace with +trace
  bit trace = 1'b0;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && dut.tick) begin
      $display(
          "set %0d ready %0d full %0d above %0d sat %0d log_corr %0d log_power %0d run %0d long %0d air %0d wait %0d gain %0d",
          wave_sample(int'(dut.index)), dut.ready, dut.full, dut.above, dut.saturated, dut.log_corr,
          dut.log_power, dut.run, dut.long_done, dut.on_air, dut.wait_rearm, rf_gain);
    end
  end

  task automatic check();
    if (det_at.size() != want_detections) begin
      test_fail($sformatf("%0d detections, expected %0d", det_at.size(), want_detections));
    end
    if (long_count != want_long)
      test_fail($sformatf("%0d long plateaus, expected %0d", long_count, want_long));
    if (lost_count != want_lost)
      test_fail($sformatf("%0d lost detections, expected %0d", lost_count, want_lost));

    // A detection lost for lack of room starts a tail that covers the whole lost
    // packet, however long, and ends within 64 sets after it without a second
    // lost detection on the end of the packet
    if (withheld >= 0) begin
      int p = withheld;
      if (lost_count != 1 || packet_of(lost_at[0]) != p)
        test_fail($sformatf("packet %0d: lost detections at %p", p, lost_at));
      if (tail_rise.size() == 0 || tail_rise[0] < lost_at[0] || tail_rise[0] > lost_at[0] + 1)
        test_fail($sformatf(
                  "no tail from the lost detection at %0d, tails rise at %p", lost_at[0], tail_rise
                  ));
      if (tail_fall.size() == 0 || tail_fall[0] < packet_end[p] || tail_fall[0] > packet_end[p] + 64)
        test_fail(
            $sformatf(
            "tail of the lost packet ended at %p, packet ends at %0d", tail_fall, packet_end[p]));
      $display("lost packet %0d from %0d to %0d: lost detection at %0d, tail from %0d to %0d", p,
               packet_start[p], packet_end[p], lost_at[0], tail_rise[0], tail_fall[0]);
    end
    if (race_kind != "" && !race_done) test_fail("no preempting decision for the race");

    // Nothing of a packet that left the air at its end is still on air, so no
    // tail may rise with its air_done
    foreach (leave_at[i]) begin
      foreach (tail_rise[j]) begin
        if (tail_rise[j] >= leave_at[i] && tail_rise[j] <= leave_at[i] + 2)
          test_fail($sformatf("tail at %0d after the packet left the air at %0d", tail_rise[j],
                              leave_at[i]));
      end
    end
    $display("%0d packets left the air at their end", leave_at.size());

    // A restart in the body starts a tail that covers the rest of the packet,
    // with no detection on the body or its end. Only the floor can end a tail
    // of an unknown packet, so it ends once the 32-set window has left the
    // packet and 32 sets more have stayed near the floor, 80 sets after the
    // packet with the pipeline.
    if (restart_at >= 0) begin
      int rise = -1;
      int fall = -1;
      foreach (tail_rise[i]) if (rise < 0 && tail_rise[i] >= restart_sent) rise = tail_rise[i];
      foreach (tail_fall[i]) if (fall < 0 && rise >= 0 && tail_fall[i] > rise) fall = tail_fall[i];
      $display("%s restart at %0d, tail from %0d to %0d, packet ends at %0d", restart_kind,
               restart_sent, rise, fall, packet_end[0]);
      if (restart_sent < 0) test_fail("no restart");
      if (restart_detections != 0)
        test_fail($sformatf("%0d detections after the restart", restart_detections));
      if (rise < 0 || rise > restart_sent + 64) test_fail("no tail after the restart");
      if (fall < packet_end[0] || fall > packet_end[0] + 80)
        test_fail($sformatf("tail ended at %0d, packet ends at %0d", fall, packet_end[0]));
    end

    // The tail of a detection on noise ends 32 to 64 sets after its timeout
    if (force_at >= 0 && det_at.size() > 0) begin
      int due = det_at[0] + timeout;
      int rise = -1;
      int fall = -1;
      foreach (tail_rise[i]) if (rise < 0 && tail_rise[i] > due) rise = tail_rise[i];
      foreach (tail_fall[i]) if (fall < 0 && rise >= 0 && tail_fall[i] > rise) fall = tail_fall[i];
      $display("detection on noise at %0d, timeout at %0d, tail from %0d to %0d", det_at[0], due,
               rise, fall);
      if (rise < 0 || rise > due + 2) test_fail("no tail after the timeout");
      if (fall < due + 32 || fall > due + 64)
        test_fail($sformatf("tail of the timeout at %0d ended at %0d", due, fall));
    end

    if (hold_gain >= 0) begin
      $display("hold: %0d gain changes, final gain %0d, law gives %0d", gain_changes.size(),
               rf_gain, hold_gain);
      if (gain_changes.size() > hold_changes)
        test_fail($sformatf("%0d gain changes, at most %0d", gain_changes.size(), hold_changes));
      if (int'(rf_gain) - hold_gain > hold_tolerance || hold_gain - int'(rf_gain) > hold_tolerance)
        test_fail($sformatf("final gain %0d, expected %0d", rf_gain, hold_gain));
    end

    // The tail must cover the rest of the packet and end within 64 sets of it
    if (close_at >= 0) begin
      $display("early close at %0d, tail from %0d to %0d, packet ends at %0d", close_at,
               tail_first, tail_last, packet_end[0]);
      if (tail_first < 0 || tail_first > close_at + 2) test_fail("no tail after the early close");
      if (tail_last < packet_end[0] || tail_last > packet_end[0] + 64)
        test_fail($sformatf("tail ended at %0d, packet ends at %0d", tail_last, packet_end[0]));
    end

    for (int p = 0; p < num_packets; p++) begin
      int hits = 0;
      int d = -1;
      for (int i = 0; i < det_at.size(); i++) begin
        if (packet_of(det_at[i]) == p) begin
          hits++;
          d = i;
        end
      end
      if (p == withheld) begin
        if (hits != 0) test_fail($sformatf("packet %0d detected without room", p));
        continue;
      end
      if (hits != 1) test_fail($sformatf("packet %0d detected %0d times", p, hits));

      // Gain steps after the previous detection and before this one
      begin
        int steps[$];
        for (int i = 0; i < gain_changes.size(); i++) begin
          if (gain_change_det[i] == d && gain_changes[i] != int'(cfg.agc_search_gain)) begin
            steps.push_back(gain_changes[i]);
          end
        end
        if (steps != packet_steps[p]) begin
          test_fail($sformatf(
                    "packet %0d saturation steps %p, expected %p", p, steps, packet_steps[p]));
        end
      end

      if (det_gains[d] - packet_gain[p] > level_tolerance || packet_gain[p] - det_gains[d] > level_tolerance) begin
        test_fail($sformatf("packet %0d gain %0d, expected %0d", p, det_gains[d], packet_gain[p]));
      end
      for (int c = 0; c < MAX_CHAINS; c++) begin
        int got = int'($signed(det_rssis[d][c]));
        int want = (c < NUM_CHAINS) ? packet_rssi[p][c] : -128;
        if (got - want > level_tolerance || want - got > level_tolerance) begin
          test_fail($sformatf("packet %0d chain %0d RSSI %0d, expected %0d", p, c, got, want));
        end
      end

      // In the mode runs the restart drops the preempting detection, and the
      // packet is taken again late in its short training. Its falling edge can
      // then hide in the correlator's refill, and the unit places a hidden
      // edge's boundary 11 sets after the detection. Otherwise only the early
      // bound is checked, because a late take's boundary comes late by design.
      // The late packets of a train are taken so close to the end of their
      // short training that the edge hides or shows in the refill's partial
      // window, so their boundary only has to lie between the detection and
      // the late bound.
      begin
        int found = 0;
        bit restarted = race_kind == "mode" && p == num_packets - 1;
        for (int i = 0; i < coarse_at.size(); i++) begin
          if (coarse_after[i] == d) begin
            int error = coarse_at[i] - (packet_start[p] + STF_LEN);
            found++;
            $display("packet %0d: detection %0d gain %0d coarse error %0d", p,
                     det_at[d] - packet_start[p], det_gains[d], error);
            if (late.exists(p)) begin
              if (coarse_at[i] <= det_at[d] || error > COARSE_LATE)
                test_fail($sformatf("packet %0d coarse boundary off by %0d", p, error));
            end else if (!(restarted && coarse_at[i] == det_at[d] + 11) &&
                         (error < -COARSE_EARLY || error > COARSE_LATE && !restarted)) begin
              test_fail($sformatf("packet %0d coarse boundary off by %0d", p, error));
            end
          end
        end
        if (found != 1) test_fail($sformatf("packet %0d has %0d coarse boundaries", p, found));
      end
    end
  endtask

  initial begin
    load();
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.chain_mask = MAX_CHAINS'((1 << NUM_CHAINS) - 1);
    cfg.det_threshold = 8'h80;
    cfg.det_plateau = 8'(plateau);
    cfg.agc_target = 8'h14;
    cfg.agc_search_gain = 7'h40;
    cfg.sat_step = 8'h14;
    cfg.acq_window = 8'h18;
    cfg.fine_fraction = 4'h8;
    cfg.preempt_margin = 8'h06;
    cfg.loss_threshold = 8'h0A;
    cfg.loss_time = 8'h0A;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    xcvr.play(wave);
    repeat (60) @(negedge clk);
    check();
    test_pass();
  end

endmodule
