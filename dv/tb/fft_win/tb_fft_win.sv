// Window buffer testbench: index-coded sample stream in, bursts checked against gen.py
module tb_fft_win;
  import dvr_pkg::*;
  import dvr_tb_pkg::*;

  parameter int NUM_CHAINS = 4;

  localparam int NUM_PIPES = NUM_CHAINS / 2;
  localparam int MAX_PACKETS = 8;
  localparam int MAX_SLIPS = 3;
  localparam int MAX_BURSTS = 640;
  localparam int LATENCY_BUDGET = 220;
  localparam int DRAIN_CYCLES = 3000;
  localparam int FD_OFF_SAMPLES = 200;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  dvr_watchdog #(.DEFAULT_CYCLES(400_000)) u_watchdog (.clk(clk));

  // Stimulus
  int num_samples;
  int num_packets;
  int total_counts;
  int cadence;
  int stream_re[];
  int stream_im[];

  int packet_tag[MAX_PACKETS];
  int packet_b[MAX_PACKETS];
  int packet_boundary_at[MAX_PACKETS];
  int packet_header_end[MAX_PACKETS];
  int packet_param_delay[MAX_PACKETS];
  int packet_ltf[MAX_PACKETS];
  int packet_sym[MAX_PACKETS];
  int packet_short[MAX_PACKETS];
  int packet_nss_m1[MAX_PACKETS];
  int packet_fd_off[MAX_PACKETS];
  int packet_flush[MAX_PACKETS];
  int packet_flush_write[MAX_PACKETS];
  int packet_flush_delay[MAX_PACKETS];
  int packet_restart[MAX_PACKETS];
  int packet_restart_cycles[MAX_PACKETS];
  int packet_restart_closes[MAX_PACKETS];
  int slip_at[MAX_PACKETS][MAX_SLIPS];
  int slip_kind[MAX_PACKETS][MAX_SLIPS];

  int num_overruns;
  int overrun_tag[MAX_PACKETS];
  int overrun_reason[MAX_PACKETS];
  int num_bursts[NUM_PIPES];
  int expect_head[NUM_PIPES][MAX_BURSTS][7];
  int expect_re[NUM_PIPES][MAX_BURSTS][FFT_SIZE];
  int expect_im[NUM_PIPES][MAX_BURSTS][FFT_SIZE];

  int stall_percent = 0;
  bit check_latency = 0;
  bit trace = 0;
  bit loaded = 0;

  initial begin
    string dir;
    int fd;
    int count;
    dir = outdir();
    stall_percent = plusarg_int("stall", 0);
    check_latency = $test$plusargs("check_latency");
    trace = $test$plusargs("trace");

    fd = $fopen({dir, "/stream.txt"}, "r");
    if (fd == 0) test_fail("no stream.txt");
    count = $fscanf(fd, "%d %d", num_samples, count);
    if (count != 2) test_fail("bad stream header");
    stream_re = new[num_samples * NUM_CHAINS];
    stream_im = new[num_samples * NUM_CHAINS];
    for (int a = 0; a < num_samples; a++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        count = $fscanf(fd, "%d %d", stream_re[a*NUM_CHAINS+c], stream_im[a*NUM_CHAINS+c]);
        if (count != 2) test_fail($sformatf("bad stream sample %0d", a));
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/events.txt"}, "r");
    if (fd == 0) test_fail("no events.txt");
    count = $fscanf(fd, "%d %d %d", num_packets, total_counts, cadence);
    if (count != 3 || num_packets > MAX_PACKETS) test_fail("bad events header");
    for (int k = 0; k < num_packets; k++) begin
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          packet_tag[k],
          packet_b[k],
          packet_boundary_at[k],
          packet_header_end[k],
          packet_param_delay[k],
          packet_ltf[k],
          packet_sym[k],
          packet_short[k],
          packet_nss_m1[k],
          packet_fd_off[k],
          packet_flush[k],
          packet_flush_write[k],
          packet_flush_delay[k],
          packet_restart[k],
          packet_restart_cycles[k],
          packet_restart_closes[k]
      );
      if (count != 16) test_fail($sformatf("bad packet %0d", k));
      for (int s = 0; s < MAX_SLIPS; s++) begin
        count = $fscanf(fd, "%d %d", slip_at[k][s], slip_kind[k][s]);
        if (count != 2) test_fail($sformatf("bad slip of packet %0d", k));
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/expect.txt"}, "r");
    if (fd == 0) test_fail("no expect.txt");
    count = $fscanf(fd, "%d", num_overruns);
    for (int k = 0; k < num_overruns; k++) begin
      count = $fscanf(fd, "%d %d", overrun_tag[k], overrun_reason[k]);
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      count = $fscanf(fd, "%d", num_bursts[p]);
      if (count != 1 || num_bursts[p] > MAX_BURSTS) test_fail("bad burst count");
      for (int b = 0; b < num_bursts[p]; b++) begin
        for (int h = 0; h < 7; h++) count = $fscanf(fd, "%d", expect_head[p][b][h]);
        for (int n = 0; n < FFT_SIZE; n++) begin
          count = $fscanf(fd, "%d %d", expect_re[p][b][n], expect_im[p][b][n]);
          if (count != 2) test_fail($sformatf("bad expected burst %0d of pipe %0d", b, p));
        end
      end
    end
    $fclose(fd);
    loaded = 1;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Interfaces and the unit
  dvr_sample_if #(.NUM_CHAINS(NUM_CHAINS)) samples ();
  dvr_event_if #(.DATA_W(16)) boundary ();
  dvr_event_if #(.DATA_W(1)) slip_request ();
  dvr_event_if #(.DATA_W(2)) overrun ();
  dvr_event_if #(.DATA_W(1)) data_window ();
  dvr_pkt_if pkt ();
  dvr_burst_if bursts[NUM_PIPES] ();
  dvr_bin_if spectrum[NUM_PIPES] ();

  logic slip_valid;
  logic slip_insert;
  logic slip_ack;
  logic fd_slot_free;
  logic index_clear = 1'b0;

  dvr_fft_win #(
      .NUM_CHAINS(NUM_CHAINS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .index_clear (index_clear),
      .samples     (samples),
      .boundary    (boundary),
      .pkt         (pkt),
      .slip_request(slip_request),
      .slip_valid  (slip_valid),
      .slip_insert (slip_insert),
      .slip_ack    (slip_ack),
      .fd_slot_free(fd_slot_free),
      .overrun     (overrun),
      .data_window (data_window),
      .bursts      (bursts)
  );

  logic [NUM_PIPES-1:0] overflow_event;

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_fft
    logic [BIN_IDX_W:0] overflow_count;
    dvr_fft u_fft (
        .clk           (clk),
        .rst_n         (rst_n),
        .samples       (bursts[p]),
        .spectrum      (spectrum[p]),
        .overflow_event(overflow_event[p]),
        .overflow_count(overflow_count)
    );
  end

  // Front end model: one set every cadence cycles, with the slip stage's drop
  // and repeat behaviour. A restart of the sample count holds index_clear for
  // its cycles and sends no set meanwhile, as the front end drops them, so
  // the set after it has index 0.
  logic fe_tick = 1'b0;
  int tick_count = 0;
  int air = 0;
  int delivered = 0;
  bit repeat_pending = 0;
  longint arrival[];
  int clear_left = 0;
  int count_base = 0;
  int restart_packet = -1;
  bit restart_done[MAX_PACKETS];

  assign slip_ack = fe_tick && slip_valid;

  initial arrival = new[1 << 16];

  always @(posedge clk) begin
    if (!rst_n || !loaded) begin
      samples.valid <= 1'b0;
      fe_tick <= 1'b0;
    end else begin
      samples.valid <= 1'b0;
      if (repeat_pending) begin
        samples.valid <= 1'b1;
        arrival[delivered] = cycle + 1;
        delivered++;
        repeat_pending = 0;
      end
      if (fe_tick) begin
        if (slip_ack && !slip_insert) begin
          air++;
        end else begin
          samples.valid <= 1'b1;
          for (int c = 0; c < NUM_CHAINS; c++) begin
            samples.data[c].re <= SAMPLE_W'(stream_re[air*NUM_CHAINS+c]);
            samples.data[c].im <= SAMPLE_W'(stream_im[air*NUM_CHAINS+c]);
          end
          arrival[delivered] = cycle + 1;
          delivered++;
          air++;
          repeat_pending = slip_ack && slip_insert;
        end
      end
      for (int k = 0; k < num_packets; k++) begin
        if (packet_restart[k] >= 0 && !restart_done[k] && delivered == packet_restart[k]) begin
          restart_done[k] = 1;
          restart_packet = k;
          clear_left = packet_restart_cycles[k];
          count_base = delivered;
        end
      end
      index_clear <= clear_left > 0;
      if (clear_left > 0) clear_left--;
      tick_count = (tick_count + 1) % cadence;
      fe_tick <= (tick_count == 0) && (delivered < total_counts) && (air < num_samples - 1)
                 && clear_left == 0;
    end
  end

  // Packet control, sync and tracker stand-ins
  bit boundary_sent[MAX_PACKETS];
  bit param_sent[MAX_PACKETS];
  bit flush_sent[MAX_PACKETS];
  bit slip_sent[MAX_PACKETS][MAX_SLIPS];
  longint header_cycle[MAX_PACKETS];
  longint param_cycle[MAX_PACKETS];
  int overruns_seen = 0;
  logic flush_pending = 1'b0;
  logic [TAG_W-1:0] flush_pending_tag;
  int flush_wait[MAX_PACKETS];
  int on_valid = 0;
  int restart_flush_wait = 0;
  logic index_clear_before = 1'b0;

  always @(posedge clk) begin
    boundary.valid <= 1'b0;
    pkt.param_valid <= 1'b0;
    pkt.flush_valid <= 1'b0;
    slip_request.valid <= 1'b0;
    if (!rst_n || !loaded) begin
      fd_slot_free <= 1'b1;
      for (int k = 0; k < MAX_PACKETS; k++) begin
        header_cycle[k] = -1;
        param_cycle[k]  = -1;
      end
    end else begin
      fd_slot_free <= 1'b1;
      for (int k = 0; k < num_packets; k++) begin
        if (!boundary_sent[k] && delivered >= packet_boundary_at[k]) begin
          boundary_sent[k] = 1;
          boundary.valid <= 1'b1;
          boundary.tag   <= TAG_W'(packet_tag[k]);
          boundary.data  <= 16'(packet_b[k] - count_base);
        end
        if (header_cycle[k] < 0 && delivered > packet_header_end[k]) header_cycle[k] = cycle;
        if (!param_sent[k] && packet_param_delay[k] >= 0 && header_cycle[k] >= 0
            && cycle >= header_cycle[k] + packet_param_delay[k]) begin
          param_sent[k]  = 1;
          param_cycle[k] = cycle + 1;
          pkt.param_valid <= 1'b1;
          pkt.param_tag <= TAG_W'(packet_tag[k]);
          pkt.param <= '0;
          pkt.param.num_ltf <= 3'(packet_ltf[k]);
          pkt.param.num_sym <= SYM_W'(packet_sym[k]);
          pkt.param.short_gi <= packet_short[k][0];
          pkt.param.nss_m1 <= STREAM_W'(packet_nss_m1[k]);
          pkt.param.narrow <= (cadence == 6);
        end
        for (int s = 0; s < MAX_SLIPS; s++) begin
          if (slip_at[k][s] >= 0 && !slip_sent[k][s] && delivered >= slip_at[k][s]) begin
            slip_sent[k][s] = 1;
            slip_request.valid <= 1'b1;
            slip_request.tag   <= TAG_W'(packet_tag[k]);
            slip_request.data  <= 1'(slip_kind[k][s]);
          end
        end
        if (packet_fd_off[k] >= 0 && delivered >= packet_fd_off[k]
            && delivered < packet_fd_off[k] + FD_OFF_SAMPLES) begin
          fd_slot_free <= 1'b0;
        end
        if (packet_flush[k] >= 0 && !flush_sent[k] && delivered >= packet_flush[k]) begin
          flush_sent[k] = 1;
          pkt.flush_valid <= 1'b1;
          pkt.flush_tag   <= TAG_W'(packet_tag[k]);
        end
        // Exact flush, counted in cycles from the set on samples.valid
        if (samples.valid && packet_flush_write[k] == on_valid) begin
          flush_wait[k] = packet_flush_delay[k];
        end
        if (flush_wait[k] > 0) begin
          flush_wait[k]--;
          if (flush_wait[k] == 0) begin
            pkt.flush_valid <= 1'b1;
            pkt.flush_tag   <= TAG_W'(packet_tag[k]);
          end
        end
      end
      if (samples.valid) on_valid++;

      // Packet control flushes the packet that a restart closes two cycles
      // after the restart starts
      if (index_clear && !index_clear_before && restart_packet >= 0
          && packet_restart_closes[restart_packet] != 0) begin
        restart_flush_wait = 2;
      end
      index_clear_before <= index_clear;
      if (restart_flush_wait > 0) begin
        restart_flush_wait--;
        if (restart_flush_wait == 0) begin
          pkt.flush_valid <= 1'b1;
          pkt.flush_tag   <= TAG_W'(packet_tag[restart_packet]);
        end
      end

      // An overrun closes the packet, so its tag is flushed next
      if (flush_pending) begin
        pkt.flush_valid <= 1'b1;
        pkt.flush_tag   <= flush_pending_tag;
        flush_pending   <= 1'b0;
      end
      if (overrun.valid) begin
        if (overruns_seen >= num_overruns) test_fail("unexpected overrun event");
        if (int'(overrun.tag) != overrun_tag[overruns_seen]
            || int'(overrun.data) != overrun_reason[overruns_seen]) begin
          test_fail($sformatf(
                    "overrun tag %0d reason %0d, expected tag %0d reason %0d",
                    overrun.tag,
                    overrun.data,
                    overrun_tag[overruns_seen],
                    overrun_reason[overruns_seen]
                    ));
        end
        overruns_seen++;
        flush_pending <= 1'b1;
        flush_pending_tag <= overrun.tag;
      end
    end
  end

  // Burst checks and latency
  int received[NUM_PIPES];
  int binned[NUM_PIPES];
  int position[NUM_PIPES];
  longint worst_budget = 0;
  longint worst_legacy = 0;
  longint worst_held = 0;
  int budget_windows = 0;
  longint backlog_until[NUM_PIPES];
  bit exempt[NUM_PIPES][MAX_BURSTS];

  // A window that completed before its packet's header result, or while the
  // pipeline was still reading such windows, is read late by design
  function automatic bit header_backlog(int p, int b);
    longint ended;
    int k;
    ended = arrival[expect_head[p][b][6]];
    if (expect_head[p][b][1] < int'(SYM_TRAIN)) return 0;
    k = packet_of(expect_head[p][b][0], expect_head[p][b][6]);
    if (k >= 0 && ended < param_cycle[k]) return 1;
    return ended < backlog_until[p];
  endfunction

  function automatic int packet_of(int tag, int end_count);
    int found = -1;
    for (int k = 0; k < num_packets; k++) begin
      if (packet_tag[k] == tag && packet_b[k] <= end_count) found = k;
    end
    return found;
  endfunction

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_check
    always @(posedge clk) begin
      if (!rst_n) begin
        spectrum[p].ready <= 1'b1;
      end else begin
        spectrum[p].ready <= ($urandom_range(99) >= stall_percent);
      end
    end

    always @(posedge clk) begin
      if (rst_n && bursts[p].valid && bursts[p].ready) begin
        int b;
        int n;
        int got_re;
        int got_im;
        b = received[p];
        n = position[p];
        got_re = int'(bursts[p].data.re);
        got_im = int'(bursts[p].data.im);
        if (b >= num_bursts[p]) test_fail($sformatf("pipe %0d: unexpected burst", p));
        if (n == 0 && trace) begin
          $display("%0d pipe %0d burst %0d tag %0d kind %0d index %0d chain %0d slips %0d exp %0d",
                   cycle, p, b, bursts[p].tag.tag, bursts[p].tag.kind, bursts[p].tag.index,
                   bursts[p].tag.chain, $signed(bursts[p].tag.slips), bursts[p].exponent);
        end
        if (n == 0) begin
          if (int'(bursts[p].tag.tag) != expect_head[p][b][0]
              || int'(bursts[p].tag.kind) != expect_head[p][b][1]
              || int'(bursts[p].tag.index) != expect_head[p][b][2]
              || int'(bursts[p].tag.chain) != expect_head[p][b][3]
              || int'(bursts[p].tag.slips) != expect_head[p][b][4]
              || int'(bursts[p].exponent) != expect_head[p][b][5]) begin
            test_fail($sformatf(
                      "pipe %0d burst %0d: tag %0d kind %0d index %0d chain %0d slips %0d exp %0d, expected %0d %0d %0d %0d %0d %0d",
                      p,
                      b,
                      bursts[p].tag.tag,
                      bursts[p].tag.kind,
                      bursts[p].tag.index,
                      bursts[p].tag.chain,
                      $signed(
                          bursts[p].tag.slips
                      ),
                      bursts[p].exponent,
                      expect_head[p][b][0],
                      expect_head[p][b][1],
                      expect_head[p][b][2],
                      expect_head[p][b][3],
                      expect_head[p][b][4],
                      expect_head[p][b][5]
                      ));
          end
        end
        if (got_re != expect_re[p][b][n] || got_im != expect_im[p][b][n]) begin
          test_fail($sformatf(
                    "pipe %0d burst %0d sample %0d: %0d %0d, expected %0d %0d",
                    p,
                    b,
                    n,
                    got_re,
                    got_im,
                    expect_re[p][b][n],
                    expect_im[p][b][n]
                    ));
        end
        if (bursts[p].last != (n == FFT_SIZE - 1)) test_fail("last misplaced");
        if (n == FFT_SIZE - 1 && expect_head[p][b][3] % 2 == 1) begin
          exempt[p][b] = header_backlog(p, b);
          if (exempt[p][b]) backlog_until[p] = cycle;
        end
        position[p] = (n + 1) % FFT_SIZE;
        if (n == FFT_SIZE - 1) received[p] = b + 1;
      end
    end

    // Latency from the window's last sample to the last bin of its second burst
    always @(posedge clk) begin
      if (rst_n && spectrum[p].valid && spectrum[p].ready && spectrum[p].last) begin
        int b;
        int kind;
        longint latency;
        b = binned[p];
        binned[p] = b + 1;
        kind = expect_head[p][b][1];
        if (expect_head[p][b][3] % 2 == 1) begin
          latency = cycle - arrival[expect_head[p][b][6]];
          if (kind <= int'(SYM_T2)) begin
            if (latency > worst_legacy) worst_legacy = latency;
          end else if (exempt[p][b]) begin
            if (latency > worst_held) worst_held = latency;
          end else begin
            budget_windows++;
            if (latency > worst_budget) worst_budget = latency;
            if (check_latency && latency > LATENCY_BUDGET) begin
              test_fail($sformatf(
                        "pipe %0d burst %0d: %0d cycles from window end to last bin", p, b, latency
                        ));
            end
          end
        end
      end
    end
  end

  // End of the run
  int slips_done = 0;

  always @(posedge clk) if (rst_n && slip_ack) slips_done++;

  // Data windows reported to packet control, one per data window queued
  int data_windows_seen = 0;
  int data_windows_read = 0;

  always @(posedge clk) if (rst_n && data_window.valid) data_windows_seen++;

  always @(posedge clk) begin
    if (rst_n && bursts[0].valid && bursts[0].ready && bursts[0].last &&
        bursts[0].tag.kind == SYM_DATA && bursts[0].tag.chain == '0)
      data_windows_read++;
  end

  initial begin
    wait (loaded && rst_n);
    wait (delivered >= total_counts || air >= num_samples - 1);
    repeat (DRAIN_CYCLES) @(posedge clk);
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (received[p] != num_bursts[p]) begin
        test_fail($sformatf("pipe %0d: %0d bursts of %0d", p, received[p], num_bursts[p]));
      end
      if (binned[p] != num_bursts[p]) test_fail($sformatf("pipe %0d: bins missing", p));
    end
    if (overruns_seen != num_overruns) begin
      test_fail($sformatf("%0d overrun events of %0d", overruns_seen, num_overruns));
    end
    // Flushed windows are reported when queued but never read
    begin
      bit flush_case = 0;
      int data_windows_sent = 0;
      for (int k = 0; k < num_packets; k++) begin
        if (packet_flush[k] >= 0 || packet_flush_write[k] >= 0 || packet_restart_closes[k] != 0)
          flush_case = 1;
        data_windows_sent += packet_sym[k];
      end
      if (data_windows_seen < data_windows_read ||
          (num_overruns == 0 && !flush_case &&
           (data_windows_seen != data_windows_read || data_windows_seen != data_windows_sent))) begin
        test_fail($sformatf(
                  "%0d data window events for %0d data windows read of %0d sent",
                  data_windows_seen, data_windows_read, data_windows_sent));
      end
    end
    $display("data window events %0d, data windows read %0d", data_windows_seen, data_windows_read);
    $display("bursts %0d per pipe, %0d overruns, slips executed %0d", num_bursts[0], overruns_seen,
             slips_done);
    $display(
        "latency window end to last bin: budgeted windows %0d worst %0d, T1/T2 worst %0d, held for header worst %0d",
        budget_windows, worst_budget, worst_legacy, worst_held);
    test_pass();
  end


endmodule
