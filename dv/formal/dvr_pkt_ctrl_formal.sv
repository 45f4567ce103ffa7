// Packet control with its record staging in a 32-word output buffer. Every
// input event may come at any cycle. One watched detection gets exactly one
// record, after its flush if it was aborted, and its record leaves in
// detection order. With PROGRESS set, the receiver is armed again within
// 120 cycles of any abort unless disabled, out of space or out of entries.
// With CLOSURE set, a watched detection gets its record within a bound once
// the acquisition timeout comes within ACQ_CYCLES of its detection.
module dvr_pkt_ctrl_formal
  import dvr_pkg::*;
#(
    parameter bit PROGRESS   = 1'b0,
    parameter bit CLOSURE    = 1'b0,
    parameter int ACQ_CYCLES = 1152,
    parameter bit STRENGTHEN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input cfg_t                    cfg,
    input cfg_t                    snapshot,
    input logic                    restart,
    input logic                    det_valid,
    input logic                    det_preempt,
    input logic                    signal_loss,
    input logic                    acq_timeout,
    input logic                    boundary_valid,
    input logic                    hdr_valid,
    input logic        [TAG_W-1:0] hdr_tag,
    input hdr_result_t             hdr_data,
    input logic        [      1:0] hdr_num_sym,
    input logic                    window_valid,
    input logic        [TAG_W-1:0] window_tag,
    input logic                    overrun_valid,
    input logic        [TAG_W-1:0] overrun_tag,
    input logic                    pay_valid,
    input logic        [TAG_W-1:0] pay_tag,
    input logic        [BYTES_W:0] pay_data,
    input logic                    word_valid,
    input logic        [TAG_W-1:0] word_tag,
    input logic        [      3:0] word_keep,
    input logic                    m_axis_tready,
    input logic                    watch_pick
);

  localparam int BUF_WORDS = 32;

  dvr_event_if boundary ();
  dvr_event_if hdr_result ();
  dvr_event_if data_window ();
  dvr_event_if win_overrun ();
  dvr_event_if fd_overrun ();
  dvr_event_if pay_done ();
  dvr_event_if written ();
  dvr_pkt_if pkt ();
  dvr_stat_if stat ();
  dvr_word_if words ();

  logic room;
  logic air_done;
  logic air_left;
  logic acq_abort;
  logic reserve_valid;
  logic [TAG_W-1:0] reserve_tag;
  logic space_ok;
  logic record_valid;
  logic [TAG_W-1:0] record_tag;
  record_t record;
  logic [11:0] out_words;
  logic m_axis_tvalid;
  logic [31:0] m_axis_tdata;
  logic [3:0] m_axis_tkeep;
  logic m_axis_tuser;
  logic m_axis_tlast;

  assign hdr_result.valid = hdr_valid;
  assign hdr_result.tag = hdr_tag;
  assign hdr_result.data = 32'(hdr_data);
  assign data_window.valid = window_valid;
  assign data_window.tag = window_tag;
  assign data_window.data = '0;
  assign win_overrun.valid = overrun_valid;
  assign win_overrun.tag = overrun_tag;
  assign win_overrun.data = '0;
  assign fd_overrun.valid = 1'b0;
  assign fd_overrun.tag = '0;
  assign fd_overrun.data = '0;
  assign pay_done.valid = pay_valid;
  assign pay_done.tag = pay_tag;
  assign pay_done.data = 32'(pay_data);
  assign words.valid = word_valid;
  assign words.tag = word_tag;
  assign words.keep = word_keep;
  assign words.data = '0;
  assign words.last = 1'b0;

  dvr_pkt_ctrl #(
      .NUM_CHAINS (2),
      .NUM_STREAMS(2)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .snapshot      (snapshot),
      .restart       (restart),
      .det_valid     (det_valid),
      .det_preempt   (det_preempt),
      .det_gain      ('0),
      .det_rssi      ('0),
      .lost_det      (1'b0),
      .long_plateau  (1'b0),
      .signal_loss   (signal_loss),
      .room          (room),
      .air_done      (air_done),
      .air_left      (air_left),
      .acq_timeout   (acq_timeout),
      .nco_update    (1'b0),
      .nco_freq      ('0),
      .boundary_valid(boundary_valid),
      .boundary_index('0),
      .acq_abort     (acq_abort),
      .boundary      (boundary),
      .hdr_result    (hdr_result),
      .hdr_num_sym   (SYM_W'(hdr_num_sym)),
      .hdr_num_ltf   (3'd1),
      .data_window   (data_window),
      .win_overrun   (win_overrun),
      .fd_overrun    (fd_overrun),
      .figure_valid  (1'b0),
      .figure_tag    ('0),
      .figure_cfo    ('0),
      .figure_sco    ('0),
      .figure_slips  ('0),
      .sinr_valid    (1'b0),
      .sinr_tag      ('0),
      .sinr_mean     ('0),
      .pay_done      (pay_done),
      .pkt           (pkt),
      .reserve_valid (reserve_valid),
      .reserve_tag   (reserve_tag),
      .space_ok      (space_ok),
      .record_valid  (record_valid),
      .record_tag    (record_tag),
      .record        (record),
      .written       (written),
      .gain          ('0),
      .out_words     (out_words),
      .drop_inc      (1'b0),
      .sat_inc       ('0),
      .fft_overflow  ('0),
      .stat          (stat)
  );

  dvr_outbuf #(
      .BUF_WORDS(BUF_WORDS)
  ) u_outbuf (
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

  // Detection only when the detector is armed, as dvr_agc_det gives it
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    if (det_valid && !det_preempt) assume (room && !dut.on_air);
    if (det_valid && det_preempt) assume (room && dut.on_air);
  end

  // Ordinals of detections and written records
  logic [2:0] take_count;
  logic [2:0] written_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_count <= '0;
      written_count <= '0;
    end else begin
      take_count <= take_count + 3'(dut.take);
      written_count <= written_count + 3'(written.valid);
    end
  end

  // Table and staging agree
  always_comb begin
    if (STRENGTHEN && started && rst_n) begin
      assert (dut.alloc_ptr == TAG_W'(take_count));
      assert (u_outbuf.order_tail == TAG_W'(take_count));
      assert (u_outbuf.order_head == TAG_W'(written_count + 3'(written.valid)));
      assert (u_outbuf.order_count == 3'(take_count - written_count - 3'(written.valid)));
      assert (3'(dut.in_flight) == 3'(take_count - written_count));
      assert (dut.in_flight <= 3'(MAX_PACKETS));
      if (written.valid) assert (written.tag == TAG_W'(written_count));
      if (u_outbuf.commit_busy) assert (u_outbuf.head_valid && u_outbuf.staged[u_outbuf.head_tag]);
      if (dut.on_air) assert (dut.open[dut.air_tag]);
      for (int t = 0; t < MAX_PACKETS; t++) begin
        assert (dut.busy[t] == (3'(TAG_W'(TAG_W'(t) - TAG_W'(written_count))) < 3'(dut.in_flight)));
        assert (dut.busy[t] == (u_outbuf.in_flight[t] || (written.valid && written.tag == TAG_W'(t))));
        if (u_outbuf.in_flight[t]) assert (u_outbuf.order[t] == TAG_W'(t));
        if (dut.open[t]) assert (dut.busy[t] && !dut.record_pending[t] && !u_outbuf.staged[t]);
        if (dut.flush_pending[t])
          assert (dut.record_pending[t] && dut.entry_cause[t] != CAUSE_NONE);
        if (pkt.flush_valid && pkt.flush_tag == TAG_W'(t)) begin
          assert (!dut.open[t] && dut.entry_cause[t] != CAUSE_NONE && !dut.flush_pending[t]);
        end
        if (u_outbuf.staged[t])
          assert (u_outbuf.in_flight[t] && !dut.open[t] && !dut.record_pending[t]);
        if (dut.record_pending[t]) assert (u_outbuf.in_flight[t] && !u_outbuf.staged[t]);
        if (record_valid && record_tag == TAG_W'(t)) begin
          assert (u_outbuf.in_flight[t] && !u_outbuf.staged[t] && !dut.open[t] &&
                  !dut.record_pending[t]);
        end
        if (u_outbuf.in_flight[t] && !dut.open[t]) begin
          assert (dut.record_pending[t] || (record_valid && record_tag == TAG_W'(t)) ||
                  u_outbuf.staged[t]);
        end
      end
    end
  end

  if (CLOSURE) begin : g_closure
    // Smallest watchdog limit instance: margin 0, normal mode, one long training
    // symbol and at most 3 data symbols, so the limit after the header is
    // (288 + 80 + 3 x 80) x 3 + 1,200 cycles. A limit is compared one cycle
    // after the counter reaches it and the close follows one cycle later.
    localparam int LIMIT_MAX = 3024;
    localparam int BOUNDARY_CLOSE = LIMIT_MAX + 2;
    localparam int RECORD_CYCLES = 6;
    localparam int AGE_MAX = ACQ_CYCLES + BOUNDARY_CLOSE - 1 + RECORD_CYCLES;
    localparam int AGE_W = $clog2(AGE_MAX + 2);

    // Acquisition of dvr_sync, from each detection to its boundary, timeout or abort
    logic sync_active;
    logic [AGE_W-1:0] sync_age;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sync_active <= 1'b0;
        sync_age <= '0;
      end else if (det_valid) begin
        sync_active <= 1'b1;
        sync_age <= AGE_W'(1);
      end else if (boundary_valid || acq_timeout || acq_abort) begin
        sync_active <= 1'b0;
      end else if (sync_active) begin
        sync_age <= sync_age + 1'b1;
      end
    end

    // Boundaries sent per tag, header results come only after them
    logic [MAX_PACKETS-1:0] boundary_sent;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        boundary_sent <= '0;
      end else begin
        for (int t = 0; t < MAX_PACKETS; t++) begin
          if (dut.take && dut.new_tag == TAG_W'(t)) boundary_sent[t] <= 1'b0;
          else if (dut.boundary.valid && dut.boundary.tag == TAG_W'(t)) boundary_sent[t] <= 1'b1;
        end
      end
    end

    always_comb begin
      if (started && rst_n) begin
        if (sync_active && sync_age >= AGE_W'(ACQ_CYCLES)) assume (acq_timeout);
        if (boundary_valid) assume (sync_active && !acq_timeout);
        if (hdr_valid) assume (boundary_sent[hdr_tag]);
      end
      assume (snapshot.watchdog_margin == '0 && !snapshot.narrow);
    end

    // Watched detection, its age and the ages at its boundary and close
    logic watching;
    logic [TAG_W-1:0] watch_tag;
    logic [2:0] watch_ordinal;
    logic [AGE_W-1:0] age;
    logic [AGE_W-1:0] boundary_age;
    logic [AGE_W-1:0] since_boundary;
    logic [AGE_W-1:0] close_age;
    logic [3:0] since_close;
    logic watch_record;

    assign watch_record = watching && record_valid && record_tag == watch_tag;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        watching <= 1'b0;
      end else if (!watching && dut.take && watch_pick) begin
        watching <= 1'b1;
        watch_tag <= dut.new_tag;
        watch_ordinal <= take_count;
        age <= AGE_W'(1);
        boundary_age <= '0;
        since_boundary <= '0;
        close_age <= '0;
        since_close <= '0;
      end else if (watching) begin
        if (watch_record) watching <= 1'b0;
        if (age != '1) age <= age + 1'b1;
        if (dut.boundary_take && dut.air_tag == watch_tag) begin
          boundary_age <= age;
          since_boundary <= AGE_W'(1);
        end else if (since_boundary != '0 && since_boundary != '1) begin
          since_boundary <= since_boundary + 1'b1;
        end
        if (dut.open[watch_tag] && dut.close[watch_tag]) begin
          close_age <= age;
          since_close <= 4'd1;
        end else if (since_close != '0 && since_close != '1) begin
          since_close <= since_close + 1'b1;
        end
      end
    end

    logic phase_acquire;
    logic phase_boundary;
    logic phase_closed;

    assign phase_acquire  = dut.open[watch_tag] && !dut.boundary_seen[watch_tag];
    assign phase_boundary = dut.open[watch_tag] && dut.boundary_seen[watch_tag];
    assign phase_closed   = !dut.open[watch_tag];

    always_comb begin
      if (started && rst_n && watching) begin
        // Closed by the timeout without a boundary, by the watchdog after one,
        // and the record follows the close
        if (phase_acquire) assert (age <= AGE_W'(ACQ_CYCLES));
        if (phase_boundary) assert (since_boundary <= AGE_W'(BOUNDARY_CLOSE));
        if (phase_closed) assert (since_close <= 4'(RECORD_CYCLES));
        assert (age <= AGE_W'(AGE_MAX));

        if (STRENGTHEN) begin
          assert (watch_tag == TAG_W'(watch_ordinal));
          assert (dut.busy[watch_tag]);
          assert (3'(watch_ordinal - written_count) < 3'(dut.in_flight));
          assert (age != '0);
          if (phase_acquire) begin
            assert (dut.on_air && dut.air_tag == watch_tag);
            assert (sync_active && sync_age == age);
            assert (!boundary_sent[watch_tag] && !dut.header_seen[watch_tag]);
            assert (since_boundary == '0 && since_close == '0);
          end
          if (phase_boundary) begin
            assert (dut.u_watchdog.running[watch_tag]);
            assert (boundary_age < AGE_W'(ACQ_CYCLES) && boundary_age != '0);
            assert (age == boundary_age + since_boundary);
            assert (20'(since_boundary) == dut.u_watchdog.elapsed[watch_tag] + 20'd1);
            assert (since_close == '0);
            if (since_boundary > AGE_W'(3)) assert (dut.u_watchdog.limited[watch_tag]);
            if (!dut.u_watchdog.limited[watch_tag]) begin
              assert ((dut.u_watchdog.request1 && dut.u_watchdog.tag1 == watch_tag &&
                       since_boundary == AGE_W'(1)) ||
                      (dut.u_watchdog.request2 && dut.u_watchdog.tag2 == watch_tag &&
                       since_boundary == AGE_W'(2)) ||
                      (dut.u_watchdog.request3 && dut.u_watchdog.tag3 == watch_tag &&
                       since_boundary == AGE_W'(3)));
            end
            if (since_boundary == AGE_W'(BOUNDARY_CLOSE)) assert (dut.expired[watch_tag]);
            if (dut.u_watchdog.limited[watch_tag]) begin
              assert (dut.u_watchdog.limit[watch_tag] <= 20'(LIMIT_MAX));
            end
          end
          if (phase_closed) begin
            assert (dut.record_pending[watch_tag] || watch_record);
            assert (since_close != '0);
            assert (close_age <= AGE_W'(ACQ_CYCLES + BOUNDARY_CLOSE - 1));
            assert (age == close_age + AGE_W'(since_close));
          end

        end
      end
    end

    // Table invariants the watchdog relies on
    always_comb begin
      if (STRENGTHEN && started && rst_n) begin
        if (dut.snapshot_load) assert (dut.busy[dut.snapshot_tag]);

        // Watchdog limit pipeline of the smallest instance
        if (dut.u_watchdog.header1) begin
          assert (dut.u_watchdog.num_ltf1 == 3'd1 && dut.u_watchdog.num_sym1 <= SYM_W'(3));
        end
        if (dut.u_watchdog.request1) begin
          assert (dut.busy[dut.u_watchdog.tag1]);
          assert (!(dut.snapshot_load && dut.snapshot_tag == dut.u_watchdog.tag1));
        end
        if (dut.u_watchdog.request2) begin
          assert (!dut.u_watchdog.narrow2 && dut.u_watchdog.base2 == 18'd288);
          assert (dut.u_watchdog.extra2 <= 18'd320);
        end
        if (dut.u_watchdog.request3) begin
          assert (!dut.u_watchdog.narrow3 && dut.u_watchdog.samples3 <= 18'd608);
        end

        for (int t = 0; t < MAX_PACKETS; t++) begin
          if (dut.busy[t] && !(dut.snapshot_load && dut.snapshot_tag == TAG_W'(t))) begin
            assert (dut.entry_cfg[t].watchdog_margin == '0 && !dut.entry_cfg[t].narrow);
          end
          if (boundary_sent[t] && dut.busy[t]) assert (dut.boundary_seen[t]);
          if (dut.header_seen[t]) assert (boundary_sent[t]);
          if (dut.header_good[t]) assert (dut.header_seen[t]);
          if (dut.open[t] && dut.boundary_seen[t] && !dut.header_seen[t]) begin
            assert (dut.on_air && dut.air_tag == TAG_W'(t));
          end
          if (dut.boundary.valid && dut.boundary.tag == TAG_W'(t)) assert (dut.boundary_seen[t]);
        end
      end
    end

    // Reachability
    always_comb begin
      if (started && rst_n) begin
        cover (watch_record && record.w0.cause == CAUSE_ACQ_TIMEOUT && since_close == 4'd3);
        cover (watch_record && since_close == 4'(RECORD_CYCLES));
        cover (watch_record && record.w0.cause == CAUSE_PREEMPTED && since_boundary != '0);
        cover (watch_record && record.w0.cause == CAUSE_NONE && dut.header_good[watch_tag]);
      end
    end
  end else if (!PROGRESS) begin : g_records
    // Watched detection
    logic watching;
    logic [TAG_W-1:0] watch_tag;
    logic [2:0] watch_ordinal;
    logic [1:0] records;
    logic flushed;
    logic [3:0] staged_wait;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        watching <= 1'b0;
      end else if (!watching && dut.take && watch_pick) begin
        watching <= 1'b1;
        watch_tag <= dut.new_tag;
        watch_ordinal <= take_count;
        records <= '0;
        flushed <= 1'b0;
        staged_wait <= '0;
      end else if (watching) begin
        if (written.valid && written.tag == watch_tag) watching <= 1'b0;
        if (record_valid && record_tag == watch_tag) records <= records + 1'b1;
        if (pkt.flush_valid && pkt.flush_tag == watch_tag) flushed <= 1'b1;
        if (u_outbuf.staged[watch_tag] && u_outbuf.head_tag == watch_tag) begin
          staged_wait <= staged_wait + 1'b1;
        end else begin
          staged_wait <= '0;
        end
      end
    end

    always_comb begin
      if (started && rst_n && watching) begin
        // Exactly one record, the flush ahead of an aborted one, none for a normal one
        if (record_valid && record_tag == watch_tag) begin
          assert (records == '0);
          assert (flushed == (record.w0.cause != CAUSE_NONE));
        end
        if (pkt.flush_valid && pkt.flush_tag == watch_tag) assert (!flushed);
        if (written.valid && written.tag == watch_tag) begin
          assert (records == 2'd1);
          assert (written_count == watch_ordinal);
        end

        // Nothing held back: a closed entry keeps its record until it is sent, and a
        // staged record at the head is written within 10 cycles
        if (!dut.open[watch_tag] && !dut.record_pending[watch_tag]) begin
          assert ((record_valid && record_tag == watch_tag) || u_outbuf.staged[watch_tag] ||
                  (written.valid && written.tag == watch_tag));
        end
        assert (staged_wait < 4'd11);

        // Strengthening
        if (STRENGTHEN) begin
          assert (watch_tag == TAG_W'(watch_ordinal));
          assert (dut.busy[watch_tag]);
          assert (3'(watch_ordinal - written_count) < 3'(dut.in_flight));
          assert (records <= 2'd1);
          if (dut.open[watch_tag]) assert (records == '0 && !flushed);
          if (dut.record_pending[watch_tag] || (record_valid && record_tag == watch_tag)) begin
            assert (records == '0);
          end
          if (dut.record_pending[watch_tag]) begin
            assert ((flushed || (pkt.flush_valid && pkt.flush_tag == watch_tag)) ==
                    (dut.entry_cause[watch_tag] != CAUSE_NONE && !dut.flush_pending[watch_tag]));
          end
          if (u_outbuf.staged[watch_tag] || (written.valid && written.tag == watch_tag)) begin
            assert (records == 2'd1);
          end
          if (!(u_outbuf.staged[watch_tag] && u_outbuf.head_tag == watch_tag) &&
              !(written.valid && written.tag == watch_tag)) begin
            assert (staged_wait == '0);
          end
          if (u_outbuf.commit_busy && u_outbuf.head_tag == watch_tag) begin
            assert (staged_wait == 4'(u_outbuf.commit_index) + 4'd1);
          end
          if (u_outbuf.staged[watch_tag] && u_outbuf.head_tag == watch_tag && !u_outbuf.commit_busy) begin
            assert (staged_wait == '0);
          end
        end
      end
    end

    // Word 0 of a written record
    record_w0_t written_w0;

    assign written_w0 = record_w0_t'(written.data);

    // Reachability
    always_comb begin
      if (started && rst_n) begin
        cover (watching && written.valid && written.tag == watch_tag && flushed && watch_ordinal == 3'd1);
        cover (watching && record_valid && record_tag == watch_tag && flushed &&
               dut.record_pending != '0);
        cover (watching && written.valid && written.tag == watch_tag && written_w0.truncated);
      end
    end
  end else begin : g_progress
    // Cycles since the packet on air was aborted without the receiver armed again
    logic abort;
    logic blocked;
    logic [7:0] rearm_wait;

    assign abort = dut.air_close && dut.air_cause != CAUSE_NONE && dut.air_cause != CAUSE_PREEMPTED &&
        !dut.take;
    assign blocked = !cfg.enable || cfg.chain_mask[1:0] == '0 || !space_ok ||
        dut.in_flight == 3'(MAX_PACKETS);

    always_ff @(posedge clk) begin
      if (!rst_n) rearm_wait <= '0;
      else if (abort) rearm_wait <= 8'd1;
      else if (rearm_wait != '0 && (stat.armed || dut.on_air || blocked)) rearm_wait <= '0;
      else if (rearm_wait != '0) rearm_wait <= rearm_wait + 1'b1;
    end

    always_comb begin
      if (started && rst_n) begin
        assert (rearm_wait < 8'd120);
        if (rearm_wait != '0) assert (!dut.on_air);
        if (rearm_wait > 8'd1) assert (stat.armed || blocked);
      end
    end

    always_comb begin
      if (started && rst_n) begin
        cover (rearm_wait == 8'd1 && stat.armed && dut.in_flight == 3'd3);
        cover (abort && dut.air_cause == CAUSE_SIGNAL_LOST);
      end
    end
  end

endmodule
