// Channel estimator testbench: bins from gen.py through the FD buffer, estimates against gen.py
module tb_chest;
  import dvr_pkg::*;

  parameter int NUM_CHAINS = 4;
  parameter int NUM_STREAMS = 4;

  localparam int PIPES = NUM_CHAINS / 2;
  localparam int SLOTS = 8;
  localparam int DESC_W = TAG_W + 3 + SYM_W + SLIP_W + EXP_W;
  localparam int MAX_PACKETS = 32;
  localparam int MAX_SYMS = 6;
  localparam longint WATCHDOG = 1_000_000;
  localparam int SUM_READS = 2 * NUM_USED_SC;
  localparam int SNR_AFTER_SUM = 40;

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

  // Stimulus and expectations
  int num_packets;
  int mask_value;
  int pk_tag[MAX_PACKETS];
  int pk_nss[MAX_PACKETS];
  int pk_bf[MAX_PACKETS];
  int pk_e1[MAX_PACKETS];
  int pk_e2[MAX_PACKETS];
  int pk_smooth[MAX_PACKETS];
  int pk_noise_legacy[MAX_PACKETS];
  int pk_noise_mimo[MAX_PACKETS];
  int pk_snr[MAX_PACKETS];
  int pk_kernel[MAX_PACKETS];
  int bin_re[MAX_PACKETS][MAX_SYMS][NUM_CHAINS][FFT_SIZE];
  int bin_im[MAX_PACKETS][MAX_SYMS][NUM_CHAINS][FFT_SIZE];
  int legacy_re[MAX_PACKETS][NUM_USED_SC][NUM_CHAINS];
  int legacy_im[MAX_PACKETS][NUM_USED_SC][NUM_CHAINS];
  int mimo_re[MAX_PACKETS][NUM_USED_SC][NUM_STREAMS][NUM_CHAINS];
  int mimo_im[MAX_PACKETS][NUM_USED_SC][NUM_STREAMS][NUM_CHAINS];
  int stall_percent = 0;
  int contend_percent = 0;

  // With +flush_on=1 (T1) or 2 (T2) the first packets are flushed 0, 1, 2
  // cycles after that slot is announced, one offset per packet. A T2 flush one
  // cycle after the announcement meets the chest's move to its sum pass.
  int flush_on = 0;
  int flush_count = 0;

  // With +flush_stalled=beat or +flush_stalled=read every third packet is
  // flushed in the cycle after a beat on chmat or a read of the FD buffer has
  // waited for its handshake, at the first such wait from a beat or read count
  // drawn for the packet. With contention the header slot that the other ports
  // read belongs to the first packet's tag, so packets of that tag are kept.
  string flush_stalled = "";
  bit stall_flush_wanted = 1'b0;
  int stall_flush_from;
  int stall_flush_planned = 0;
  int stall_flushes[3] = '{0, 0, 0};
  int snr_lost = 0;
  bit packet_flushed = 1'b0;
  longint packet_flush_cycle;
  int packet_reads = 0;
  int packet_snr_reports = 0;
  bit stall_flush_due = 1'b0;
  int stall_pass;

  function automatic int ltf_symbols(input int nss);
    return nss == 1 ? 1 : nss == 2 ? 2 : 4;
  endfunction

  initial begin
    string outdir;
    int fd;
    int count;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("contend=%d", contend_percent));
    contend_last = $test$plusargs("contend_last");
    void'($value$plusargs("flush_on=%d", flush_on));
    void'($value$plusargs("flush_stalled=%s", flush_stalled));
    if (flush_stalled != "" && flush_stalled != "beat" && flush_stalled != "read")
      fail({"unknown +flush_stalled=", flush_stalled});
    flush_count = flush_on == 1 ? 2 : flush_on == 2 ? 3 : 0;
    fd = $fopen({outdir, "/stim.txt"}, "r");
    if (fd == 0) fail("no stim.txt");
    count = $fscanf(fd, "%d %d", num_packets, mask_value);
    if (count != 2 || num_packets < 1 || num_packets > MAX_PACKETS) fail("bad packet count");
    for (int p = 0; p < num_packets; p++) begin
      count = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d", pk_tag[p], pk_nss[p], pk_bf[p], pk_e1[p],
                      pk_e2[p], pk_smooth[p], pk_noise_legacy[p], pk_noise_mimo[p], pk_snr[p],
                      pk_kernel[p]);
      if (count != 10) fail($sformatf("bad header of packet %0d", p));
      if (pk_nss[p] > NUM_STREAMS) fail("more streams than the build");
      for (int n = 0; n < 2 + ltf_symbols(pk_nss[p]); n++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          for (int k = 0; k < FFT_SIZE; k++) begin
            count = $fscanf(fd, "%d %d", bin_re[p][n][c][k], bin_im[p][n][c][k]);
            if (count != 2) fail($sformatf("bad bin of packet %0d", p));
          end
        end
      end
      for (int i = 0; i < NUM_USED_SC; i++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          count = $fscanf(fd, "%d %d", legacy_re[p][i][c], legacy_im[p][i][c]);
          if (count != 2) fail("bad legacy expectation");
        end
      end
      for (int i = 0; i < NUM_USED_SC; i++) begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          for (int c = 0; c < NUM_CHAINS; c++) begin
            count = $fscanf(fd, "%d %d", mimo_re[p][i][s][c], mimo_im[p][i][s][c]);
            if (count != 2) fail("bad estimate expectation");
          end
        end
      end
    end
    $fclose(fd);
  end

  // FD buffer and chest
  logic [NUM_CHAINS-1:0] chain_mask;
  logic [7:0] smooth_snr;
  logic [SLOTS-1:0] slot_full;
  logic [SLOTS-1:0][DESC_W-1:0] slot_desc;
  logic [3:0] free_count;
  logic slot_available;
  logic pilot_valid;
  logic [1:0] pilot_index;
  logic [TAG_W-1:0] pilot_tag;
  logic pilot_legacy;
  logic [STREAM_W-1:0] pilot_nss_m1;
  chan_t [NUM_STREAMS-1:0][NUM_CHAINS-1:0] pilot_data;
  logic snr_valid;
  logic [TAG_W-1:0] snr_tag;
  logic signed [11:0] snr_db;
  logic [1:0] smooth_kernel;

  dvr_bin_if spectrum[PIPES] ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) chest_rd ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) track_rd ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) det_rd ();
  dvr_pkt_if pkt ();
  dvr_event_if done ();
  dvr_event_if overrun ();
  dvr_event_if boundary ();

  // Each packet's fine boundary reopens its tag after a flush
  logic boundary_valid = 1'b0;
  logic [TAG_W-1:0] boundary_tag = '0;

  assign boundary.valid = boundary_valid;
  assign boundary.tag = boundary_tag;
  assign boundary.data = '0;
  dvr_chmat_if #(.NUM_CHAINS(NUM_CHAINS), .NUM_STREAMS(NUM_STREAMS)) chmat ();

  assign chain_mask = NUM_CHAINS'(mask_value);

  dvr_fdbuf #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_fdbuf (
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

  dvr_chest #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .chain_mask(chain_mask),
      .smooth_snr(smooth_snr),
      .fd_done(done),
      .pkt(pkt),
      .fd(chest_rd),
      .chmat(chmat),
      .pilot_valid(pilot_valid),
      .pilot_index(pilot_index),
      .pilot_tag(pilot_tag),
      .pilot_legacy(pilot_legacy),
      .pilot_nss_m1(pilot_nss_m1),
      .pilot_data(pilot_data),
      .snr_valid(snr_valid),
      .snr_tag(snr_tag),
      .snr_db(snr_db),
      .smooth_kernel(smooth_kernel)
  );

  // With +contend=N the tracker and detector ports each read a held header
  // slot on about N% of the cycles, so that the chest waits for its grants.
  // With +contend_last both also ask whenever the last read of a smoothing
  // step asks for priority, that is when its rotator plan would not fit a
  // cycle later.
  bit contend_last;
  int contend_slot = -1;
  logic [1:0] other_valid = '0;
  logic [BIN_IDX_W-1:0] other_bin[2];
  logic [1:0] other_granted = '0;

  assign track_rd.req_valid = other_valid[0];
  assign track_rd.req_slot = 3'(contend_slot);
  assign track_rd.req_bin = other_bin[0];
  assign track_rd.req_release = 1'b0;
  assign det_rd.req_valid = other_valid[1];
  assign det_rd.req_slot = 3'(contend_slot);
  assign det_rd.req_bin = other_bin[1];
  assign det_rd.req_release = 1'b0;

  always @(negedge clk) begin
    other_granted[0] <= other_valid[0] && track_rd.req_ready;
    other_granted[1] <= other_valid[1] && det_rd.req_ready;
  end

  always @(posedge clk) begin
    #1;
    for (int r = 0; r < 2; r++) begin
      if (contend_slot < 0) begin
        other_valid[r] = 1'b0;
      end else if (!other_valid[r] || other_granted[r]) begin
        other_valid[r] = $urandom_range(0, 99) < contend_percent ||
            (contend_last && chest_rd.req_priority);
        other_bin[r] = BIN_IDX_W'($urandom_range(0, FFT_SIZE - 1));
      end
    end
  end

  // Smoothing last reads that waited for a grant, that asked for priority,
  // and that took priority over another port
  int last_read_waits = 0;
  int priority_reads = 0;
  int priority_contended = 0;

  always @(negedge clk) begin
    if (rst_n && chest_rd.req_valid && dut.smoothing && dut.issue_last_read) begin
      if (!chest_rd.req_ready) last_read_waits++;
      if (chest_rd.req_priority) priority_reads++;
      if (chest_rd.req_priority && (track_rd.req_valid || det_rd.req_valid)) priority_contended++;
    end
  end

  logic param_valid = 1'b0;
  logic [TAG_W-1:0] param_tag = '0;
  pkt_param_t param = '0;

  assign pkt.param_valid = param_valid;
  assign pkt.param_tag = param_tag;
  assign pkt.param = param;
  logic flush_valid = 1'b0;
  logic [TAG_W-1:0] flush_tag = '0;
  bit flush_armed = 1'b0;
  bit flush_sent = 1'b0;
  longint flush_at;

  logic stall_flush_valid = 1'b0;
  logic [TAG_W-1:0] stall_flush_tag = '0;

  assign pkt.flush_valid = flush_valid || stall_flush_valid;
  assign pkt.flush_tag = stall_flush_valid ? stall_flush_tag : flush_tag;

  // Flush driven at the falling edge, so that an offset of 0 lands in the
  // announcement's own cycle
  always @(negedge clk) begin
    if (rst_n && !flush_armed && packet >= 0 && packet < flush_count && done.valid &&
        done.tag == TAG_W'(pk_tag[packet]) &&
        done.data[DESC_W-TAG_W-1-:3] == 3'(flush_on == 1 ? SYM_T1 : SYM_T2)) begin
      flush_armed = 1'b1;
      flush_at = cycle + longint'(packet);
      flush_tag = TAG_W'(pk_tag[packet]);
    end
    flush_valid = flush_armed && !flush_sent && cycle == flush_at;
    if (flush_valid) flush_sent = 1'b1;
  end

  // FFT side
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

  function automatic int bitrev(input int value);
    int result = 0;
    for (int b = 0; b < BIN_IDX_W; b++) if (value[b]) result |= 1 << (BIN_IDX_W - 1 - b);
    return result;
  endfunction

  // One symbol on every pipeline, chains in turn
  task automatic send_symbol(input int p, input int n, input sym_kind_e kind, input int index,
                             input int exponent);
    for (int slot = 0; slot < 2; slot++) begin
      for (int i = 0; i < FFT_SIZE; i++) begin
        for (int q = 0; q < PIPES; q++) begin
          int c;
          int k;
          c = 2 * q + slot;
          k = bitrev(i);
          bin_valid[q] = mask_value[c];
          bin_data[q] = '{re: 16'(bin_re[p][n][c][k]), im: 16'(bin_im[p][n][c][k])};
          bin_index[q] = BIN_IDX_W'(k);
          bin_last[q] = i == FFT_SIZE - 1;
          bin_tag[q] = '{
              tag: TAG_W'(pk_tag[p]),
              kind: kind,
              index: SYM_W'(index),
              chain: CHAIN_W'(c),
              slips: '0
          };
          bin_exponent[q] = EXP_W'(exponent);
        end
        @(posedge clk);
        #1;
      end
    end
    for (int q = 0; q < PIPES; q++) bin_valid[q] = 1'b0;
  endtask

  // Output checks
  int packet = -1;
  int beats = 0;
  bit legacy_phase = 1'b1;
  bit ready_random;
  longint last_data_cycle;
  longint start_cycle;
  int pilot_latency_max[3] = '{0, 0, 0};
  int last_latency_max[3] = '{0, 0, 0};
  int interval_min[5];
  int interval_max[5];
  int checked_matrices = 0;
  int pilots_seen = 0;
  int snr_checked = 0;
  int kernel_count[3];

  always @(posedge clk) begin
    #1 chmat.ready = stall_percent == 0 || $urandom_range(0, 99) >= stall_percent;
  end

  always @(negedge clk) begin
    if (rst_n && snr_valid) begin
      if (packet < 0) fail("SNR before any packet");
      if (packet < flush_count || packet_flushed)
        fail($sformatf("SNR report of flushed packet %0d", packet));
      if (int'(snr_db) != pk_snr[packet])
        fail($sformatf("packet %0d: SNR %0d/16 dB, want %0d/16", packet, snr_db, pk_snr[packet]));
      if (int'(smooth_kernel) != pk_kernel[packet])
        fail($sformatf("packet %0d: kernel %0d, want %0d", packet, smooth_kernel, pk_kernel[packet]));
      if (int'(snr_tag) != pk_tag[packet]) fail("SNR tag");
      snr_checked++;
      packet_snr_reports++;
      kernel_count[pk_kernel[packet]]++;
    end
    if (rst_n && pilot_valid != (chmat.valid && chmat.ready && chmat.pilot))
      fail("pilot port out of step with the channel output");
    if (rst_n && pilot_valid && pilot_legacy != legacy_phase) fail("pilot legacy flag");
    if (rst_n && packet_flushed && chmat.valid)
      fail($sformatf("packet %0d: beat offered from its flush cycle on", packet));
    if (rst_n && packet_flushed && cycle > packet_flush_cycle && chest_rd.req_valid)
      fail($sformatf("packet %0d: read requested after its flush cycle", packet));
    if (rst_n && chmat.valid && chmat.ready) begin
      int position;
      int nss;
      int want_noise;
      if (packet < 0) fail("output before any packet");
      if (packet < flush_count) fail($sformatf("output of flushed packet %0d", packet));
      position = beats;
      nss = legacy_phase ? 1 : pk_nss[packet];
      want_noise = legacy_phase ? pk_noise_legacy[packet] : pk_noise_mimo[packet];
      if (chmat.pilot != (position < NUM_PILOT_SC)) fail($sformatf("pilot flag at beat %0d", position));
      if (int'(chmat.subcarrier) != (position < NUM_PILOT_SC ? position : position - NUM_PILOT_SC))
        fail($sformatf("subcarrier %0d at beat %0d", chmat.subcarrier, position));
      if (chmat.last != (position == NUM_USED_SC - 1)) fail("last flag");
      if (chmat.legacy != legacy_phase) fail($sformatf("legacy flag at beat %0d", position));
      if (int'(chmat.tag) != pk_tag[packet]) fail("tag");
      if (int'(chmat.nss_m1) != nss - 1) fail("stream count");
      if (chmat.beamformed != (!legacy_phase && pk_bf[packet] != 0)) fail("beamformed flag");
      if (int'(chmat.noise_var) != want_noise)
        fail($sformatf("packet %0d %s noise %0d, want %0d", packet, legacy_phase ? "legacy" : "MIMO",
                       chmat.noise_var, want_noise));
      for (int s = 0; s < NUM_STREAMS; s++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          int want_re;
          int want_im;
          if (legacy_phase) begin
            want_re = s == 0 ? legacy_re[packet][position][c] : 0;
            want_im = s == 0 ? legacy_im[packet][position][c] : 0;
          end else begin
            want_re = mimo_re[packet][position][s][c];
            want_im = mimo_im[packet][position][s][c];
          end
          if (int'(chmat.data[s][c].re) != want_re || int'(chmat.data[s][c].im) != want_im)
            fail($sformatf("packet %0d %s beat %0d stream %0d chain %0d: %0d %0d, want %0d %0d",
                           packet, legacy_phase ? "legacy" : "MIMO", position, s, c,
                           chmat.data[s][c].re, chmat.data[s][c].im, want_re, want_im));
        end
      end
      checked_matrices++;
      if (chmat.pilot) pilots_seen++;

      // Cadence of data beats and latency from the last training symbol
      if (!chmat.pilot && position > NUM_PILOT_SC) begin
        int gap;
        gap = int'(cycle - last_data_cycle);
        if (gap < interval_min[nss]) interval_min[nss] = gap;
        if (gap > interval_max[nss]) interval_max[nss] = gap;
        if (gap < 2 * nss) fail($sformatf("data beats %0d cycles apart with %0d streams", gap, nss));
        if (stall_percent == 0 && contend_percent == 0 && gap != 2 * nss)
          fail($sformatf("data beats %0d cycles apart with %0d streams and no stall", gap, nss));
      end
      if (!chmat.pilot) last_data_cycle = cycle;
      if (!legacy_phase) begin
        int kernel;
        kernel = pk_bf[packet] == 0 ? pk_kernel[packet] : 0;
        if (position == NUM_PILOT_SC - 1 && int'(cycle - start_cycle) > pilot_latency_max[kernel])
          pilot_latency_max[kernel] = int'(cycle - start_cycle);
        if (position == NUM_USED_SC - 1 && int'(cycle - start_cycle) > last_latency_max[kernel])
          last_latency_max[kernel] = int'(cycle - start_cycle);
      end
      beats++;
    end
  end

  // Sum pass to SNR report and legacy pass
  int sum_reads = 0;
  longint last_read_cycle;
  bit sum_pass_open = 1'b0;

  always @(negedge clk) begin
    if (rst_n && snr_valid) begin
      if (sum_reads != SUM_READS)
        fail($sformatf("packet %0d: %0d reads before the SNR report, want %0d", packet, sum_reads,
                       SUM_READS));
      if (int'(cycle - last_read_cycle) != SNR_AFTER_SUM)
        fail($sformatf("packet %0d: SNR report %0d cycles after the last sum read, want %0d", packet,
                       cycle - last_read_cycle, SNR_AFTER_SUM));
      if (!chest_rd.req_valid) fail($sformatf("packet %0d: no legacy read with the SNR report", packet));
      sum_pass_open = 1'b0;
    end else if (rst_n && sum_pass_open && chest_rd.req_valid && chest_rd.req_ready) begin
      sum_reads++;
      last_read_cycle = cycle;
    end
  end

  // Flush after a waiting beat or read. The wait is seen at the falling edge
  // and the flush is driven just after the next rising edge, like chmat.ready,
  // so that the output checks at the falling edge see the flush cycle settled.
  always @(negedge clk) begin
    if (rst_n && chest_rd.req_valid && chest_rd.req_ready) packet_reads++;
    if (rst_n && stall_flush_wanted && !flush_sent && !stall_flush_due) begin
      if (flush_stalled == "beat") begin
        stall_flush_due = chmat.valid && !chmat.ready &&
            (legacy_phase ? beats : NUM_USED_SC + beats) >= stall_flush_from;
        stall_pass = legacy_phase ? 1 : 2;
      end else begin
        stall_flush_due = chest_rd.req_valid && !chest_rd.req_ready &&
            packet_reads >= stall_flush_from;
        stall_pass = packet_reads < SUM_READS ? 0 : legacy_phase ? 1 : 2;
      end
    end
  end

  always @(posedge clk) begin
    #1 stall_flush_valid = stall_flush_due;
    if (stall_flush_due) begin
      stall_flush_tag = TAG_W'(pk_tag[packet]);
      stall_flush_due = 1'b0;
      flush_sent = 1'b1;
      packet_flushed = 1'b1;
      packet_flush_cycle = cycle;
      stall_flushes[stall_pass]++;
      if (packet_snr_reports == 0) snr_lost++;
    end
  end

  // Latency starts when the last training slot is complete
  always @(negedge clk) begin
    if (rst_n && done.valid && done.data[DESC_W-TAG_W-1-:3] == 3'(SYM_HDR))
      contend_slot = int'(done.data[3+DESC_W-1-:3]);
    if (rst_n && done.valid && done.data[DESC_W-TAG_W-1-:3] == 3'(SYM_TRAIN) && packet >= 0 &&
        int'(done.data[SYM_W+SLIP_W+EXP_W-1-:SYM_W]) == ltf_symbols(pk_nss[packet]) - 1)
      start_cycle = cycle;
  end

  // Packets one after another
  initial begin
    for (int i = 0; i < 5; i++) begin
      interval_min[i] = 1 << 30;
      interval_max[i] = 0;
    end
    for (int i = 0; i < 3; i++) kernel_count[i] = 0;
    for (int q = 0; q < PIPES; q++) bin_valid[q] = 1'b0;
    smooth_snr = 8'd20;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (5) @(posedge clk);
    #1;
    if (contend_percent > 0 || contend_last) begin
      send_symbol(0, 0, SYM_HDR, 7, 0);
      while (contend_slot < 0) begin
        @(posedge clk);
        #1;
      end
    end
    for (int p = 0; p < num_packets; p++) begin
      bit param_first;
      smooth_snr = 8'(pk_smooth[p]);
      packet = p;
      beats = 0;
      legacy_phase = 1'b1;
      sum_reads = 0;
      sum_pass_open = p >= flush_count;
      flush_armed = 1'b0;
      flush_sent = 1'b0;
      packet_flushed = 1'b0;
      packet_reads = 0;
      packet_snr_reports = 0;
      stall_flush_wanted = flush_stalled != "" && p % 3 == 1 &&
          !(contend_slot >= 0 && pk_tag[p] == pk_tag[0]);
      if (stall_flush_wanted) begin
        // Counts from every pass in turn. The legacy pass reads as many bins
        // as the sum pass.
        if (flush_stalled == "beat")
          stall_flush_from = $urandom_range(0, 40) +
              (stall_flush_planned % 2 == 0 ? 0 : NUM_USED_SC);
        else
          stall_flush_from = stall_flush_planned % 3 == 2 ? 2 * SUM_READS + $urandom_range(0, 30) :
              (stall_flush_planned % 3) * SUM_READS + $urandom_range(0, 90);
        stall_flush_planned++;
      end
      boundary_tag = TAG_W'(pk_tag[p]);
      boundary_valid = 1'b1;
      @(posedge clk);
      #1 boundary_valid = 1'b0;
      send_symbol(p, 0, SYM_T1, 0, pk_e1[p]);
      if (p < flush_count) begin
        if (flush_on == 2) begin
          repeat ($urandom_range(0, 20)) @(posedge clk);
          #1;
          send_symbol(p, 1, SYM_T2, 0, pk_e1[p]);
        end
        while (!flush_sent) begin
          @(posedge clk);
          #1;
        end
        repeat (300) @(posedge clk);
        #1;
        if (free_count != SLOTS)
          fail($sformatf("flushed packet %0d left %0d slots held", p, SLOTS - free_count));
        continue;
      end
      repeat ($urandom_range(0, 20)) @(posedge clk);
      #1;
      send_symbol(p, 1, SYM_T2, 0, pk_e1[p]);
      while (beats < NUM_USED_SC && !flush_sent) begin
        @(posedge clk);
        #1;
      end
      if (!flush_sent) begin
        param_first = $urandom_range(0, 1) != 0;
        param.nss_m1 = STREAM_W'(pk_nss[p] - 1);
        param.beamformed = pk_bf[p] != 0;
        param.num_ltf = 3'(ltf_symbols(pk_nss[p]));
        param_tag = TAG_W'(pk_tag[p]);
        if (param_first) begin
          param_valid = 1'b1;
          @(posedge clk);
          #1 param_valid = 1'b0;
        end
        legacy_phase = 1'b0;
        beats = 0;
        for (int n = 0; n < ltf_symbols(pk_nss[p]); n++) begin
          repeat ($urandom_range(0, 30)) @(posedge clk);
          #1;
          send_symbol(p, 2 + n, SYM_TRAIN, n, pk_e2[p]);
        end
        if (!param_first) begin
          repeat ($urandom_range(0, 30)) @(posedge clk);
          #1 param_valid = 1'b1;
          start_cycle = cycle;
          @(posedge clk);
          #1 param_valid = 1'b0;
        end
        while (beats < NUM_USED_SC && !flush_sent) begin
          @(posedge clk);
          #1;
        end
      end

      // A flushed packet leaves nothing behind, and the next one starts clean
      if (flush_sent) begin
        repeat (300) @(posedge clk);
        #1;
        if (free_count != SLOTS - (contend_slot >= 0))
          fail($sformatf("flushed packet %0d left %0d slots held", p,
                         SLOTS - (contend_slot >= 0) - free_count));
        continue;
      end
      if (stall_flush_wanted)
        fail($sformatf("packet %0d: no %s waited from count %0d on", p, flush_stalled,
                       stall_flush_from));
      if (packet_snr_reports != 1)
        fail($sformatf("packet %0d: %0d SNR reports", p, packet_snr_reports));
      repeat (10) @(posedge clk);
      #1;
      if (free_count != SLOTS - (contend_slot >= 0))
        fail($sformatf("packet %0d left %0d slots held", p, SLOTS - free_count));
    end
    if (snr_checked != num_packets - flush_count - snr_lost) fail("SNR reports missing");
    if (flush_stalled != "") begin
      if (stall_flush_planned == 0) fail("no packet to flush");
      $display("flushes after a waiting %s: %0d in the sum pass, %0d legacy, %0d estimate",
               flush_stalled, stall_flushes[0], stall_flushes[1], stall_flushes[2]);
    end
    if (contend_percent > 0 || contend_last)
      $display("smoothing last reads: %0d cycles waiting, %0d with priority, %0d of them over another port",
               last_read_waits, priority_reads, priority_contended);
    if (contend_last && (priority_contended == 0 || priority_contended != priority_reads))
      fail("a priority read of the chest met no other port");
    $display("packets %0d, matrices checked %0d, pilots %0d, kernels none %0d, 3-tap %0d, 5-tap %0d",
             num_packets, checked_matrices, pilots_seen, kernel_count[0], kernel_count[1],
             kernel_count[2]);
    for (int s = 1; s <= NUM_STREAMS; s++) begin
      if (interval_max[s] > 0)
        $display("data cadence with %0d streams: %0d to %0d cycles", s, interval_min[s], interval_max[s]);
    end
    $display("from the last training slot, unsmoothed: 4th pilot after %0d cycles, last after %0d",
             pilot_latency_max[0], last_latency_max[0]);
    $display("from the last training slot, 3-tap: 4th pilot after %0d cycles, last after %0d",
             pilot_latency_max[1], last_latency_max[1]);
    $display("from the last training slot, 5-tap: 4th pilot after %0d cycles, last after %0d",
             pilot_latency_max[2], last_latency_max[2]);
    $display("TEST PASSED");
    $finish;
  end

endmodule
