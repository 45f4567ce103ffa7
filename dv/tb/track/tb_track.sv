// Tracker bench: FD buffer and tracker with stand-ins for the window unit, chest and detector
module tb_track;
  import dvr_pkg::*;

  parameter int NUM_CHAINS = 4;
  parameter int NUM_STREAMS = 4;

  localparam int PIPES = NUM_CHAINS / 2;
  localparam int SLOT_W = 3;
  localparam int TAG = 2;
  localparam int MAX_SYMBOLS = 600;
  localparam longint WATCHDOG = 400_000;
  localparam int LATENCY_LIMIT = 64;

  // Tolerances against the reference, see the design note
  localparam real PHASE_TOL = 12.0;
  localparam real RAMP_TOL = 3.0;
  localparam real NCO_TOL = 24.0;
  localparam real SCO_TOL = 10.0;
  // Mean over the last quarter of the packet against the applied offsets
  localparam real CFO_CONVERGE_TOL = 20.0;
  localparam real SCO_CONVERGE_TOL = 25.0;

  localparam real PI = 3.14159265358979323846;
  localparam int PILOT_K[4] = '{-21, -7, 7, 21};
  localparam int PILOT_BIN[4] = '{43, 57, 7, 21};

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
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

  // Files from gen.py
  int cfg_chains;
  int cfg_streams;
  int cfg_ltf;
  int cfg_sgi;
  int num_symbols;
  real truth_cfo;
  real truth_sco;
  int legacy_re[4][NUM_CHAINS];
  int legacy_im[4][NUM_CHAINS];
  int mimo_re[4][MAX_STREAMS][NUM_CHAINS];
  int mimo_im[4][MAX_STREAMS][NUM_CHAINS];
  int sym_kind[MAX_SYMBOLS];
  int sym_index[MAX_SYMBOLS];
  real pilot_re[MAX_SYMBOLS][NUM_CHAINS][4];
  real pilot_im[MAX_SYMBOLS][NUM_CHAINS][4];
  int exp_phase[MAX_SYMBOLS];
  real exp_ramp[MAX_SYMBOLS];
  real exp_nco[MAX_SYMBOLS];
  real exp_sco[MAX_SYMBOLS];
  int exp_slips[MAX_SYMBOLS];
  int exp_request[MAX_SYMBOLS];
  bit converge;

  initial begin
    string outdir;
    int fd;
    int count;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    converge = $test$plusargs("converge");

    fd = $fopen({outdir, "/config.txt"}, "r");
    if (fd == 0) fail("no config.txt");
    count = $fscanf(
        fd,
        "%d %d %d %d %d %f %f",
        cfg_chains,
        cfg_streams,
        cfg_ltf,
        cfg_sgi,
        num_symbols,
        truth_cfo,
        truth_sco
    );
    if (count != 7 || cfg_chains != NUM_CHAINS || cfg_streams > NUM_STREAMS ||
        num_symbols > MAX_SYMBOLS) begin
      fail("config.txt does not match the build");
    end
    $fclose(fd);

    fd = $fopen({outdir, "/legacy.txt"}, "r");
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if ($fscanf(fd, "%d %d", legacy_re[p][c], legacy_im[p][c]) != 2) fail("bad legacy.txt");
      end
    end
    $fclose(fd);

    fd = $fopen({outdir, "/mimo.txt"}, "r");
    for (int p = 0; p < 4; p++) begin
      for (int s = 0; s < MAX_STREAMS; s++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          if ($fscanf(fd, "%d %d", mimo_re[p][s][c], mimo_im[p][s][c]) != 2) fail("bad mimo.txt");
        end
      end
    end
    $fclose(fd);

    fd = $fopen({outdir, "/symbols.txt"}, "r");
    for (int m = 0; m < num_symbols; m++) begin
      if ($fscanf(fd, "%d %d", sym_kind[m], sym_index[m]) != 2) fail("bad symbols.txt");
      for (int c = 0; c < NUM_CHAINS; c++) begin
        for (int p = 0; p < 4; p++) begin
          if ($fscanf(fd, "%f %f", pilot_re[m][c][p], pilot_im[m][c][p]) != 2) fail("bad pilot");
        end
      end
    end
    $fclose(fd);

    fd = $fopen({outdir, "/expected.txt"}, "r");
    for (int m = 0; m < num_symbols; m++) begin
      if ($fscanf(
              fd,
              "%d %f %f %f %d %d",
              exp_phase[m],
              exp_ramp[m],
              exp_nco[m],
              exp_sco[m],
              exp_slips[m],
              exp_request[m]
          ) != 6) begin
        fail("bad expected.txt");
      end
    end
    $fclose(fd);
  end

  // FD buffer and tracker
  dvr_bin_if spectrum[PIPES] ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) chest_rd ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) track_rd ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) det_rd ();
  dvr_pkt_if pkt ();
  dvr_event_if #(.DATA_W(32)) done ();
  dvr_event_if #(.DATA_W(32)) overrun ();
  dvr_event_if boundary ();

  // No flushes here, so no tag needs reopening
  assign boundary.valid = 1'b0;
  assign boundary.tag = '0;
  assign boundary.data = '0;
  dvr_event_if #(.DATA_W(32)) slip_request ();
  dvr_chmat_if #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) pilot_chan ();

  logic [7:0] slot_full;
  logic [7:0][TAG_W+3+SYM_W+SLIP_W+EXP_W-1:0] slot_desc;
  logic [SLOT_W:0] free_count;
  logic slot_available;

  dvr_fdbuf #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_fdbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .chain_mask    ('1),
      .spectrum      (spectrum),
      .chest_rd      (chest_rd),
      .track_rd      (track_rd),
      .det_rd        (det_rd),
      .pkt           (pkt),
      .boundary      (boundary),
      .done          (done),
      .overrun       (overrun),
      .slot_full     (slot_full),
      .slot_desc     (slot_desc),
      .free_count    (free_count),
      .slot_available(slot_available)
  );

  logic nco_clear;
  logic corr_valid;
  logic [TAG_W-1:0] corr_tag;
  sym_kind_e corr_kind;
  logic [SYM_W-1:0] corr_index;
  logic [PHASE_W-1:0] corr_phase;
  logic [PHASE_W-1:0] corr_ramp;
  logic signed [FREQ_W-1:0] nco_correction;
  logic figure_valid;
  logic [TAG_W-1:0] figure_tag;
  logic signed [FREQ_W-1:0] figure_cfo;
  logic signed [15:0] figure_sco;
  logic signed [SLIP_W-1:0] figure_slips;
  logic figure_hold;
  logic signed [FREQ_W-1:0] acq_fine;
  int fine_plusarg;

  initial begin
    if (!$value$plusargs("fine=%d", fine_plusarg)) fine_plusarg = 0;
    acq_fine = FREQ_W'(fine_plusarg);
  end

  dvr_track #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_done     (done),
      .fd_rd         (track_rd),
      .pilot_chan    (pilot_chan),
      .pkt           (pkt),
      .nco_clear     (nco_clear),
      .figure_hold   (figure_hold),
      .acq_fine      (acq_fine),
      .corr_valid    (corr_valid),
      .corr_tag      (corr_tag),
      .corr_kind     (corr_kind),
      .corr_index    (corr_index),
      .corr_phase    (corr_phase),
      .corr_ramp     (corr_ramp),
      .slip_request  (slip_request),
      .nco_correction(nco_correction),
      .figure_valid  (figure_valid),
      .figure_tag    (figure_tag),
      .figure_cfo    (figure_cfo),
      .figure_sco    (figure_sco),
      .figure_slips  (figure_slips)
  );

  // Bursts into the FD buffer
  logic bin_valid;
  bin_t bin_data[PIPES];
  logic [BIN_IDX_W-1:0] bin_index;
  logic bin_last;
  burst_tag_t bin_tag[PIPES];

  for (genvar p = 0; p < PIPES; p++) begin : g_pipe_if
    assign spectrum[p].valid = bin_valid;
    assign spectrum[p].data = bin_data[p];
    assign spectrum[p].index = bin_index;
    assign spectrum[p].last = bin_last;
    assign spectrum[p].tag = bin_tag[p];
    assign spectrum[p].exponent = '0;
    assign spectrum[p].overflow = 1'b0;
  end

  function automatic int round_bin(input real value);
    int rounded;
    rounded = $rtoi($floor(value + 0.5));
    if (rounded > 32767) return 32767;
    if (rounded < -32768) return -32768;
    return rounded;
  endfunction

  // Slips the window unit has made, by tracked symbol
  int slip_step_at[MAX_SYMBOLS + 4];
  int slips_now;
  int tag_now = TAG;

  // With +reuse a first packet on the same tag carries its pilots and pilot
  // channels a quarter turn on, which leaves the tracker's outputs unchanged
  // but makes any channel it keeps for the next packet wrong by 16,384.
  bit turned = 1'b0;
  longint land_cycle[MAX_SYMBOLS];

  task automatic write_burst(input sym_kind_e kind, input int index, input int slips,
                             input int symbol);
    for (int half = 0; half < 2; half++) begin
      for (int b = 0; b < FFT_SIZE; b++) begin
        bin_valid = 1'b1;
        bin_index = BIN_IDX_W'(b);
        bin_last  = b == FFT_SIZE - 1;
        for (int p = 0; p < PIPES; p++) begin
          int c;
          c = 2 * p + half;
          bin_tag[p] = '{
              tag: TAG_W'(tag_now),
              kind: kind,
              index: SYM_W'(index),
              chain: CHAIN_W'(c),
              slips: SLIP_W'(slips)
          };
          bin_data[p] = '0;
          if (symbol >= 0) begin
            for (int q = 0; q < 4; q++) begin
              if (b == PILOT_BIN[q]) begin
                real turn;
                real re;
                real im;
                turn = 2.0 * PI * PILOT_K[q] * slips / 64.0;
                re = pilot_re[symbol][c][q] * $cos(turn) - pilot_im[symbol][c][q] * $sin(turn);
                im = pilot_re[symbol][c][q] * $sin(turn) + pilot_im[symbol][c][q] * $cos(turn);
                if (turned) begin
                  real swap;
                  swap = re;
                  re   = -im;
                  im   = swap;
                end
                bin_data[p].re = BIN_W'(round_bin(re));
                bin_data[p].im = BIN_W'(round_bin(im));
              end
            end
          end
        end
        @(posedge clk);
        #1;
      end
    end
    bin_valid = 1'b0;
    bin_last  = 1'b0;
    if (symbol >= 0) land_cycle[symbol] = cycle - 1;
  endtask

  task automatic send_pilot_set(input bit mimo);
    for (int p = 0; p < 4; p++) begin
      pilot_chan.valid = 1'b1;
      pilot_chan.pilot = 1'b1;
      pilot_chan.subcarrier = SC_IDX_W'(p);
      pilot_chan.last = p == 3;
      pilot_chan.tag = TAG_W'(tag_now);
      pilot_chan.nss_m1 = mimo ? STREAM_W'(cfg_streams - 1) : '0;
      pilot_chan.beamformed = 1'b0;
      pilot_chan.noise_var = '0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          int re;
          int im;
          if (mimo) begin
            re = mimo_re[p][s][c];
            im = mimo_im[p][s][c];
          end else begin
            re = (s == 0) ? legacy_re[p][c] : 0;
            im = (s == 0) ? legacy_im[p][c] : 0;
          end
          pilot_chan.data[s][c].re = CH_W'(turned ? -im : re);
          pilot_chan.data[s][c].im = CH_W'(turned ? re : im);
        end
      end
      @(posedge clk);
      #1;
    end
    pilot_chan.valid = 1'b0;
  endtask

  function automatic int slips_for(input int symbol);
    int total;
    total = 0;
    for (int m = 0; m <= symbol; m++) total += slip_step_at[m];
    return total;
  endfunction

  int period;
  bit stimulus_done;
  int reuse;
  int handover;
  int first_symbols;
  int flush_at;
  int flush_delay;

  // With +flush_offset=K the flush lands K cycles after the FD buffer
  // announces symbol flush_at, instead of flush_delay cycles after its last
  // bin. The tracker would pop that symbol one cycle after the announcement.
  int flush_offset;
  bit flush_armed = 1'b0;
  bit flush_sent = 1'b0;
  longint flush_cycle;
  longint cycle_count = 0;

  always @(posedge clk) cycle_count <= cycle_count + 1;

  always @(negedge clk) begin
    if (rst_n && flush_offset >= 0 && flush_at > 0 && !flush_armed && done.valid &&
        int'(done.data[25:23]) == sym_kind[flush_at] &&
        int'(done.data[22:12]) == sym_index[flush_at] && done.tag == TAG_W'(tag_now)) begin
      flush_armed = 1'b1;
      flush_cycle = cycle_count + longint'(flush_offset);
    end
    if (flush_armed && !flush_sent && cycle_count == flush_cycle) begin
      pkt.flush_valid = 1'b1;
      pkt.flush_tag = TAG_W'(tag_now);
      flush_sent = 1'b1;
    end else if (flush_sent && flush_offset >= 0) begin
      pkt.flush_valid = 1'b0;
    end
  end

  // With +reuse the second packet's T1 is announced in the cycle in which
  // another tag is flushed
  bit other_armed = 1'b0;
  bit other_sent = 1'b0;
  bit other_done = 1'b0;

  always @(negedge clk) begin
    if (other_sent) begin
      pkt.flush_valid = 1'b0;
      other_sent = 1'b0;
    end else if (other_armed && done.valid && done.data[25:23] == 3'(SYM_T1) &&
                 done.tag == TAG_W'(tag_now)) begin
      pkt.flush_valid = 1'b1;
      pkt.flush_tag = TAG_W'(tag_now + 1);
      other_armed = 1'b0;
      other_sent = 1'b1;
      other_done = 1'b1;
    end
  end

  // With +handover the second packet runs on the next tag, and the first
  // packet's tag is flushed in the cycle in which the tracker starts the
  // second packet's header symbol 0 (+handover_on=0), or takes the last beat
  // of its legacy (1) or MIMO (2) pilot set
  int handover_on;
  bit handover_armed = 1'b0;
  bit handover_sent = 1'b0;
  bit handover_done = 1'b0;
  bit handover_hit;

  always_comb begin
    case (handover_on)
      1, 2: begin
        handover_hit = pilot_chan.valid && pilot_chan.last &&
            pilot_chan.tag == TAG_W'(tag_now) && (pilot_chan.nss_m1 != '0) == (handover_on == 2);
      end
      default: begin
        handover_hit = u_dut.job_start && u_dut.head.kind == SYM_HDR && u_dut.head.index == '0 &&
            u_dut.head.tag == TAG_W'(tag_now);
      end
    endcase
  end

  always @(negedge clk) begin
    if (handover_sent) begin
      pkt.flush_valid = 1'b0;
      handover_sent = 1'b0;
    end else if (handover_armed && handover_hit) begin
      pkt.flush_valid = 1'b1;
      pkt.flush_tag = TAG_W'(TAG);
      handover_armed = 1'b0;
      handover_sent = 1'b1;
      handover_done = 1'b1;
    end
  end

  task automatic pulse_nco_clear();
    nco_clear = 1'b1;
    @(posedge clk);
    #1;
    nco_clear = 1'b0;
  endtask

  // Counts and the NCO back to idle before the next packet
  task automatic clear_between_packets();
    corrections = 0;
    figures = 0;
    for (int m = 0; m < MAX_SYMBOLS + 4; m++) slip_step_at[m] = 0;
    pulse_nco_clear();
    repeat (100) @(posedge clk);
    #1;
  endtask

  // One packet from T1 up to symbol count - 1
  task automatic run_packet(input int count);
    write_burst(SYM_T1, 0, 0, -1);
    repeat (64) @(posedge clk);
    #1;
    write_burst(SYM_T2, 0, 0, -1);
    repeat (32) @(posedge clk);
    #1;
    send_pilot_set(1'b0);
    repeat (80) @(posedge clk);
    #1;

    for (int m = 0; m < count; m++) begin
      if (m == 2) begin
        // header result, stream training and the MIMO pilot channels
        pkt.param_valid = 1'b1;
        pkt.param_tag = TAG_W'(tag_now);
        pkt.param.num_ltf = 3'(cfg_ltf);
        pkt.param.short_gi = cfg_sgi != 0;
        pkt.param.nss_m1 = STREAM_W'(cfg_streams - 1);
        @(posedge clk);
        #1;
        pkt.param_valid = 1'b0;
        for (int t = 0; t < cfg_ltf; t++) begin
          repeat (240 - 2 * FFT_SIZE - 1) @(posedge clk);
          #1;
          write_burst(SYM_TRAIN, t, slips_for(m), -1);
        end
        repeat (32) @(posedge clk);
        #1;
        send_pilot_set(1'b1);
        repeat (240 - 2 * FFT_SIZE - 36) @(posedge clk);
        #1;
      end else if (m > 0) begin
        period = (sym_kind[m] == 4 && cfg_sgi != 0) ? 216 : 240;
        repeat (period - 2 * FFT_SIZE) @(posedge clk);
        #1;
      end
      slips_now = slips_for(m);
      write_burst(sym_kind_e'(sym_kind[m]), sym_index[m], slips_now, m);
    end
  endtask

  initial begin
    bin_valid = 1'b0;
    bin_last = 1'b0;
    bin_index = '0;
    pilot_chan.valid = 1'b0;
    pkt.param_valid = 1'b0;
    pkt.flush_valid = 1'b0;
    pkt.param_tag = '0;
    pkt.param = '0;
    pkt.flush_tag = '0;
    nco_clear = 1'b0;
    stimulus_done = 1'b0;
    if (!$value$plusargs("flush_at=%d", flush_at)) flush_at = 0;
    if (!$value$plusargs("flush_delay=%d", flush_delay)) flush_delay = 20;
    if (!$value$plusargs("flush_offset=%d", flush_offset)) flush_offset = -1;
    if (!$value$plusargs("reuse=%d", reuse)) reuse = 0;
    if (!$value$plusargs("handover=%d", handover)) handover = 0;
    if (!$value$plusargs("handover_on=%d", handover_on)) handover_on = 0;
    for (int m = 0; m < MAX_SYMBOLS + 4; m++) slip_step_at[m] = 0;
    repeat (10) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (10) @(posedge clk);
    #1;
    pulse_nco_clear();
    repeat (100) @(posedge clk);
    #1;

    // A packet flushed while symbol flush_at is in work, then the full packet on the next tag
    if (flush_at > 0) begin
      run_packet(flush_at + 1);
      if (flush_offset >= 0) begin
        while (!flush_sent) begin
          @(posedge clk);
          #1;
        end
        tag_now = (TAG + 1) % MAX_PACKETS;
      end else begin
        repeat (flush_delay - 1) @(posedge clk);
        #1;
        pkt.flush_valid = 1'b1;
        pkt.flush_tag = TAG_W'(tag_now);
        tag_now = (TAG + 1) % MAX_PACKETS;
        @(posedge clk);
        #1;
        pkt.flush_valid = 1'b0;
      end
      repeat (300) @(posedge clk);
      #1;
      if (corrections != flush_at) begin
        fail($sformatf("%0d corrections before the flush, expected %0d", corrections, flush_at));
      end
      if (free_count != 4'd8) fail("FD buffer slots left held after the flush");
      if (nco_correction != '0) fail("NCO correction left on after the flush");
      if (flush_offset >= 0)
        $display("flush %0d cycles after symbol %0d was announced", flush_offset, flush_at);
      else $display("flush during symbol %0d, %0d cycles after it landed", flush_at, flush_delay);
      clear_between_packets();
    end

    // A packet that ends without a flush, then the full packet on the same or the next tag
    first_symbols = reuse > 0 ? reuse : handover;
    if (first_symbols > 0) begin
      turned = reuse > 0;
      run_packet(first_symbols);
      turned = 1'b0;
      while (free_count != 4'd8) begin
        @(posedge clk);
        #1;
      end
      repeat (100) @(posedge clk);
      #1;
      if (corrections != first_symbols) begin
        fail($sformatf("%0d corrections on the first packet, expected %0d", corrections,
                       first_symbols));
      end
      clear_between_packets();
      other_armed = reuse > 0;
      handover_armed = handover > 0;
      if (handover > 0) tag_now = (TAG + 1) % MAX_PACKETS;
    end

    run_packet(num_symbols);
    repeat (400) @(posedge clk);
    if (reuse > 0 && !other_done) fail("no flush of another tag at the second T1");
    if (reuse > 0) $display("tag %0d flushed in the cycle of the second T1", (tag_now + 1) % 4);
    if (handover > 0 && !handover_done) fail("no flush of the first tag at the second packet's start");
    if (handover > 0) $display("tag %0d flushed as the tracker started tag %0d", TAG, tag_now);
    stimulus_done = 1'b1;
  end

  // Window unit: a slip asked for after tracked symbol m moves symbol m + 2 on
  int corrections;
  int slip_requests;
  int matched_requests;

  always @(posedge clk) begin
    if (rst_n && slip_request.valid) begin
      int step;
      int symbol;
      symbol = corrections - 1;
      step   = slip_request.data[0] ? -1 : 1;
      if (slip_request.tag != TAG_W'(tag_now)) fail("slip request with a wrong tag");
      slip_step_at[symbol+2] = slip_step_at[symbol+2] + step;
      slip_requests++;
      $display("slip %s requested after symbol %0d", step < 0 ? "insert" : "drop", symbol);
      begin
        bit found;
        found = 1'b0;
        for (int m = symbol - 1; m <= symbol + 1; m++) begin
          if (m >= 0 && m < num_symbols && exp_request[m] == -step) found = 1'b1;
        end
        if (!found) fail($sformatf("slip after symbol %0d not expected near there", symbol));
        matched_requests++;
      end
    end
  end

  // Chest stand-in: reads and releases the training slots
  // Queued slots are kept as tag x 8 + slot, and a flush drops its own tag's
  int   chest_slots[$];
  logic chest_busy;
  int   chest_bin;
  int   chest_slot;
  int   chest_tag;

  always @(posedge clk) begin
    if (rst_n && done.valid) begin
      logic [2:0] kind;
      kind = done.data[25:23];
      if (kind != 3'(SYM_HDR) && kind != 3'(SYM_DATA))
        chest_slots.push_back(8 * int'(done.tag) + int'(done.data[30:28]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      chest_busy <= 1'b0;
      chest_bin  <= 0;
    end else if (pkt.flush_valid) begin
      if (chest_tag == int'(pkt.flush_tag)) chest_busy <= 1'b0;
      chest_slots = chest_slots.find(entry) with (entry / 8 != int'(pkt.flush_tag));
    end else if (!chest_busy && chest_slots.size() > 0) begin
      chest_busy <= 1'b1;
      chest_bin  <= 0;
      chest_slot <= chest_slots[0] % 8;
      chest_tag  <= chest_slots[0] / 8;
      chest_slots.pop_front();
    end else if (chest_busy && chest_rd.req_ready) begin
      chest_bin <= chest_bin + 1;
      if (chest_bin == FFT_SIZE - 1) chest_busy <= 1'b0;
    end
  end

  assign chest_rd.req_valid = chest_busy;
  assign chest_rd.req_slot = 3'(chest_slot);
  assign chest_rd.req_bin = 6'(chest_bin);
  assign chest_rd.req_release = chest_bin == FFT_SIZE - 1;

  // Detector stand-in: after each correction, a slow read of the whole slot
  int slot_of[MAX_SYMBOLS];
  int det_slots[$];
  logic det_busy;
  int det_bin;
  int det_slot;
  int det_tag;
  int det_gap;

  always @(posedge clk) begin
    if (rst_n && done.valid) begin
      int kind;
      int index;
      kind  = int'(done.data[25:23]);
      index = int'(done.data[22:12]);
      for (int m = 0; m < num_symbols; m++) begin
        if (sym_kind[m] == kind && sym_index[m] == index) slot_of[m] = int'(done.data[30:28]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      det_busy <= 1'b0;
      det_bin  <= 0;
      det_gap  <= 0;
    end else if (pkt.flush_valid) begin
      if (det_tag == int'(pkt.flush_tag)) det_busy <= 1'b0;
      det_slots = det_slots.find(entry) with (entry / 8 != int'(pkt.flush_tag));
    end else if (!det_busy && det_slots.size() > 0) begin
      det_busy <= 1'b1;
      det_bin  <= 0;
      det_slot <= det_slots[0] % 8;
      det_tag  <= det_slots[0] / 8;
      det_slots.pop_front();
    end else if (det_busy && det_gap > 0) begin
      det_gap <= det_gap - 1;
    end else if (det_busy && det_rd.req_ready) begin
      det_bin <= det_bin + 1;
      det_gap <= $urandom_range(0, 4);
      if (det_bin == FFT_SIZE - 1) det_busy <= 1'b0;
    end
  end

  assign det_rd.req_valid = det_busy && det_gap == 0;
  assign det_rd.req_slot = 3'(det_slot);
  assign det_rd.req_bin = 6'(det_bin);
  assign det_rd.req_release = det_bin == FFT_SIZE - 1;

  // Checks of every correction and figure
  real max_phase_error;
  real max_ramp_error;
  real max_nco_error;
  real max_sco_error;
  int  max_latency;
  real late_cfo_error;
  real late_sco_error;
  real late_count;

  function automatic real wrap_phase(input real value);
    real result;
    result = value;
    while (result > 32768.0) result -= 65536.0;
    while (result < -32768.0) result += 65536.0;
    return result;
  endfunction

  function automatic real abs_real(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  initial begin
    corrections = 0;
    slip_requests = 0;
    matched_requests = 0;
    max_phase_error = 0.0;
    max_ramp_error = 0.0;
    max_nco_error = 0.0;
    max_sco_error = 0.0;
    max_latency = 0;
    late_cfo_error = 0.0;
    late_sco_error = 0.0;
    late_count = 0.0;
  end

  always @(negedge clk) begin
    if (rst_n && corr_valid) begin
      int  m;
      int  latency;
      real phase_error;
      real ramp_error;
      m = corrections;
      if (m >= num_symbols) fail("more corrections than symbols");
      if (int'(corr_kind) != sym_kind[m] || int'(corr_index) != sym_index[m] ||
          corr_tag != TAG_W'(tag_now)) begin
        fail($sformatf("correction %0d names the wrong symbol", m));
      end
      latency = int'(cycle - land_cycle[m]);
      if (latency > max_latency) max_latency = latency;
      if (latency > LATENCY_LIMIT) fail($sformatf("symbol %0d took %0d cycles", m, latency));

      phase_error = wrap_phase(real'(corr_phase) - real'(exp_phase[m]));
      ramp_error = real'($signed(corr_ramp)) -
          (exp_ramp[m] + 1024.0 * real'(slips_for(m) - exp_slips[m]));
      if (abs_real(phase_error) > max_phase_error) max_phase_error = abs_real(phase_error);
      if (abs_real(ramp_error) > max_ramp_error) max_ramp_error = abs_real(ramp_error);
      if (abs_real(phase_error) > PHASE_TOL) begin
        fail($sformatf("symbol %0d phase %0d, reference %0d", m, corr_phase, exp_phase[m]));
      end
      if (abs_real(ramp_error) > RAMP_TOL) begin
        fail($sformatf("symbol %0d ramp %0d, reference %f", m, $signed(corr_ramp), exp_ramp[m]));
      end
      det_slots.push_back(8 * int'(corr_tag) + slot_of[m]);
      corrections++;
    end

    if (rst_n && figure_valid) begin
      int  m;
      real nco_error;
      real sco_error;
      m = corrections - 1;
      nco_error = real'(figure_cfo) - exp_nco[m];
      sco_error = real'(figure_sco) - exp_sco[m];
      if (abs_real(nco_error) > max_nco_error) max_nco_error = abs_real(nco_error);
      if (abs_real(sco_error) > max_sco_error) max_sco_error = abs_real(sco_error);
      if (abs_real(nco_error) > NCO_TOL) begin
        fail($sformatf("symbol %0d frequency %0d, reference %f", m, figure_cfo, exp_nco[m]));
      end
      if (abs_real(sco_error) > SCO_TOL) begin
        fail($sformatf("symbol %0d SCO %0d, reference %f", m, figure_sco, exp_sco[m]));
      end
      if (int'(figure_slips) != -slips_for(m)) fail($sformatf("symbol %0d slip figure", m));
      if (m >= num_symbols * 3 / 4) begin
        late_cfo_error += real'(figure_cfo) - truth_cfo;
        late_sco_error += real'(figure_sco) - truth_sco;
        late_count += 1.0;
      end
    end
  end

  // Output trace, for comparing two versions of the design on one case
  int trace_fd = 0;

  initial begin
    string dir;
    if (!$value$plusargs("outdir=%s", dir)) dir = ".";
    trace_fd = $fopen({dir, "/trace.txt"}, "w");
  end

  always @(negedge clk) begin
    if (rst_n && trace_fd != 0 && corr_valid) begin
      $fdisplay(trace_fd, "corr %0d %0d %0d %0d %0d", corr_tag, corr_kind, corr_index, corr_phase,
                corr_ramp);
    end
    if (rst_n && trace_fd != 0 && figure_valid) begin
      $fdisplay(trace_fd, "figure %0d %0d %0d %0d %0d", figure_tag, figure_cfo, figure_sco,
                figure_slips, nco_correction);
    end
    if (rst_n && trace_fd != 0 && slip_request.valid) begin
      $fdisplay(trace_fd, "slip %0d %0d", slip_request.tag, slip_request.data[0]);
    end
  end

  // Figure hold over symbols hold_from to hold_from + hold_count - 1. A symbol's
  // figures come out in the cycle after its correction is counted, and while
  // the hold lasts the outputs keep the figures of the symbol before it.
  int hold_from;
  int hold_count;
  int figures;
  int held_cfo;
  int held_sco;
  int held_slips;

  initial begin
    if (!$value$plusargs("hold_from=%d", hold_from)) hold_from = -1;
    if (!$value$plusargs("hold_count=%d", hold_count)) hold_count = 0;
    figures = 0;
  end

  assign figure_hold = hold_from >= 0 && corrections > hold_from &&
      corrections <= hold_from + hold_count;

  always @(negedge clk) begin
    if (rst_n && figure_valid) begin
      figures++;
      held_cfo = int'(figure_cfo);
      held_sco = int'(figure_sco);
      held_slips = int'(figure_slips);
    end
    if (rst_n && figure_hold && figures > 0) begin
      if (figure_valid) fail($sformatf("figures of symbol %0d during the hold", corrections - 1));
      if (int'(figure_cfo) != held_cfo || int'(figure_sco) != held_sco ||
          int'(figure_slips) != held_slips) begin
        fail($sformatf("figures changed during the hold, at symbol %0d", corrections - 1));
      end
    end
  end

  // The NCO carries the same frequency as the figure
  always @(negedge clk) begin
    if (rst_n && figure_valid && nco_correction != figure_cfo) begin
      fail("NCO correction differs from the frequency figure");
    end
  end

  initial begin
    int expected_requests;
    wait (stimulus_done);
    expected_requests = 0;
    for (int m = 0; m < num_symbols; m++) if (exp_request[m] != 0) expected_requests++;
    if (corrections != num_symbols)
      fail($sformatf("%0d corrections for %0d symbols", corrections, num_symbols));
    if (figures != num_symbols - hold_count)
      fail($sformatf("%0d figures for %0d symbols and %0d held", figures, num_symbols, hold_count));
    if (slip_requests != expected_requests) begin
      fail($sformatf("%0d slip requests, reference %0d", slip_requests, expected_requests));
    end
    late_cfo_error /= late_count;
    late_sco_error /= late_count;
    if (converge && abs_real(late_cfo_error) > CFO_CONVERGE_TOL) begin
      fail($sformatf("frequency %f away from the applied offset", late_cfo_error));
    end
    if (converge && abs_real(late_sco_error) > SCO_CONVERGE_TOL) begin
      fail($sformatf("SCO %f away from the applied offset", late_sco_error));
    end
    if (free_count != 4'd8) fail("FD buffer slots left held");
    $display("symbols %0d, slips %0d, latency max %0d cycles", num_symbols, slip_requests,
             max_latency);
    $display("max error: phase %.2f LSB, ramp %.2f LSB, NCO %.2f, SCO %.2f", max_phase_error,
             max_ramp_error, max_nco_error, max_sco_error);
    $display("last quarter mean: CFO %.2f and SCO %.2f from the applied offsets (%.1f, %.1f)",
             late_cfo_error, late_sco_error, truth_cfo, truth_sco);
    $display("TEST PASSED");
    $finish;
  end

endmodule
