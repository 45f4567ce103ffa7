// Packet control. We keep a table of four packets in flight, one entry per tag,
// taken in detection order and freed when the output buffer has written the
// record. Events from the other units fill the entry and close it, an early
// close flushes the tag from every unit, and each closed entry hands its record
// to the output buffer, which stages it until the packets ahead are written.
module dvr_pkt_ctrl
  import dvr_pkg::*;
#(
    parameter  int NUM_CHAINS  = 4,
    parameter  int NUM_STREAMS = 4,
    localparam int NUM_PIPES   = (NUM_CHAINS + 1) / 2
) (
    input logic clk,
    input logic rst_n,

    // Register block
    /* verilator lint_off UNUSEDSIGNAL */  // only the enable and chain mask of the live value are read
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // the table keeps the whole snapshot, only packet fields are read
    input cfg_t snapshot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic restart,

    // Detection
    input  logic                       det_valid,
    input  logic                       det_preempt,
    input  logic [    GAIN_W-1:0]      det_gain,
    input  logic [MAX_CHAINS-1:0][7:0] det_rssi,
    input  logic                       lost_det,
    input  logic                       long_plateau,
    input  logic                       signal_loss,
    output logic                       room,
    output logic                       air_done,
    output logic                       air_left,

    // Acquisition
    input  logic                         acq_timeout,
    input  logic                         nco_update,
    input  logic signed     [FREQ_W-1:0] nco_freq,
    input  logic                         boundary_valid,
    input  logic            [      31:0] boundary_index,
    output logic                         acq_abort,
           dvr_event_if.src              boundary,

    // Header and symbols
          dvr_event_if.dst             hdr_result,
    input logic            [SYM_W-1:0] hdr_num_sym,
    input logic            [      2:0] hdr_num_ltf,
          dvr_event_if.dst             data_window,
          dvr_event_if.dst             win_overrun,
          dvr_event_if.dst             fd_overrun,

    // Record figures
    input logic                                          figure_valid,
    input logic            [      TAG_W-1:0]             figure_tag,
    input logic signed     [     FREQ_W-1:0]             figure_cfo,
    input logic signed     [           15:0]             figure_sco,
    input logic signed     [     SLIP_W-1:0]             figure_slips,
    input logic                                          sinr_valid,
    input logic            [      TAG_W-1:0]             sinr_tag,
    input logic            [NUM_STREAMS-1:0][SINR_W-1:0] sinr_mean,
          dvr_event_if.dst                               pay_done,

    // Parameters and flushes
    dvr_pkt_if.ctrl pkt,

    // Output buffer
    output logic                        reserve_valid,
    output logic            [TAG_W-1:0] reserve_tag,
    input  logic                        space_ok,
    output logic                        record_valid,
    output logic            [TAG_W-1:0] record_tag,
    output record_t                     record,
           dvr_event_if.dst             written,

    // Events of other units, passed on to the register block
    input logic [    GAIN_W-1:0] gain,
    input logic [          11:0] out_words,
    input logic                  drop_inc,
    input logic [NUM_CHAINS-1:0] sat_inc,
    input logic [ NUM_PIPES-1:0] fft_overflow,

    dvr_stat_if.src stat
);

  localparam int COUNT_W = $clog2(MAX_PACKETS + 1);

  initial begin
    if (NUM_STREAMS < 1 || NUM_STREAMS > NUM_CHAINS) $fatal(1, "NUM_STREAMS out of range");
  end

  // Table state
  logic [MAX_PACKETS-1:0] busy;
  logic [MAX_PACKETS-1:0] open;
  logic [MAX_PACKETS-1:0] flush_pending;
  logic [MAX_PACKETS-1:0] record_pending;
  logic [MAX_PACKETS-1:0] boundary_seen;
  logic [MAX_PACKETS-1:0] header_seen;
  logic [MAX_PACKETS-1:0] header_good;
  logic [MAX_PACKETS-1:0] pay_checked;
  logic [MAX_PACKETS-1:0] pay_crc_ok;
  logic [MAX_PACKETS-1:0] acq_freq_seen;
  logic [MAX_PACKETS-1:0] figure_seen;
  logic [TAG_W-1:0] alloc_ptr;
  logic [COUNT_W-1:0] in_flight;

  // Table fields
  cfg_t entry_cfg[MAX_PACKETS];
  cause_e entry_cause[MAX_PACKETS];
  logic [15:0] entry_seq[MAX_PACKETS];
  logic [31:0] entry_time[MAX_PACKETS];
  logic [GAIN_W-1:0] entry_gain[MAX_PACKETS];
  logic [MAX_CHAINS-1:0][7:0] entry_rssi[MAX_PACKETS];
  hdr_fields_t entry_fields[MAX_PACKETS];
  logic entry_crc_ok[MAX_PACKETS];
  logic [SYM_W-1:0] entry_num_sym[MAX_PACKETS];
  logic [SYM_W-1:0] entry_data_syms[MAX_PACKETS];
  logic [BYTES_W-1:0] entry_bytes[MAX_PACKETS];
  logic signed [FREQ_W-1:0] entry_acq_freq[MAX_PACKETS];
  logic signed [FREQ_W-1:0] entry_cfo[MAX_PACKETS];
  logic signed [15:0] entry_sco[MAX_PACKETS];
  logic signed [SLIP_W-1:0] entry_slips[MAX_PACKETS];
  logic [MAX_STREAMS-1:0][7:0] entry_sinr[MAX_PACKETS];

  // Detection, flush and record picks
  logic take;
  logic [TAG_W-1:0] new_tag;
  logic flush_issue;
  logic [TAG_W-1:0] flush_pick;
  logic record_issue;
  logic [TAG_W-1:0] record_pick;

  // Counters
  logic [31:0] cycle;
  logic [15:0] seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
      seq   <= '0;
    end else begin
      cycle <= cycle + 1'b1;
      if (take) seq <= seq + 1'b1;
    end
  end

  // Detection and arming
  logic snapshot_load;
  logic [TAG_W-1:0] snapshot_tag;

  assign new_tag = alloc_ptr;
  assign take = det_valid && !busy[alloc_ptr];
  assign room = !busy[alloc_ptr] && space_ok;
  assign reserve_valid = take;
  assign reserve_tag = new_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr     <= '0;
      in_flight     <= '0;
      snapshot_load <= 1'b0;
    end else begin
      if (take) alloc_ptr <= alloc_ptr + 1'b1;
      in_flight     <= in_flight + COUNT_W'(take) - COUNT_W'(written.valid);
      snapshot_load <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) snapshot_tag <= new_tag;
  end

  // Packet on air
  logic on_air;
  logic [TAG_W-1:0] air_tag;
  logic air_leave;

  assign air_leave = on_air && open[air_tag] && header_good[air_tag] &&
      entry_data_syms[air_tag] == entry_num_sym[air_tag];

  // Close causes per entry, lowest number first
  logic [MAX_PACKETS-1:0] close;
  cause_e close_cause[MAX_PACKETS];
  logic [MAX_PACKETS-1:0] expired;
  hdr_result_t result;

  assign result = hdr_result_t'(hdr_result.data);

  always_comb begin
    for (int e = 0; e < MAX_PACKETS; e++) begin
      logic here;
      logic mine;
      here = on_air && air_tag == TAG_W'(e);
      mine = open[e];
      close[e] = 1'b0;
      close_cause[e] = CAUSE_NONE;
      if (mine) begin
        close[e] = 1'b1;
        if (pay_done.valid && pay_done.tag == TAG_W'(e) && header_good[e]) begin
          close_cause[e] = CAUSE_NONE;
        end else if (here && acq_timeout && !boundary_seen[e]) begin
          close_cause[e] = CAUSE_ACQ_TIMEOUT;
        end else if (hdr_result.valid && hdr_result.tag == TAG_W'(e) && !header_seen[e] &&
                     !result.crc_ok) begin
          close_cause[e] = CAUSE_HDR_CRC;
        end else if (hdr_result.valid && hdr_result.tag == TAG_W'(e) && !header_seen[e] &&
                     !result.supported) begin
          close_cause[e] = CAUSE_UNSUPPORTED;
        end else if (here && take && det_preempt) begin
          close_cause[e] = CAUSE_PREEMPTED;
        end else if (here && signal_loss && boundary_seen[e]) begin
          close_cause[e] = CAUSE_SIGNAL_LOST;
        end else if (expired[e]) begin
          close_cause[e] = CAUSE_PKT_TIMEOUT;
        end else if (here && (restart || !cfg.enable)) begin
          close_cause[e] = CAUSE_DISABLED;
        end else if ((win_overrun.valid && win_overrun.tag == TAG_W'(e)) ||
                     (fd_overrun.valid && fd_overrun.tag == TAG_W'(e))) begin
          close_cause[e] = CAUSE_INTERNAL;
        end else begin
          close[e] = 1'b0;
        end
      end
    end
  end

  // Air state and the detector's re-arm
  logic   air_close;
  cause_e air_cause;

  assign air_close = on_air && close[air_tag];
  assign air_cause = close_cause[air_tag];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      on_air    <= 1'b0;
      air_tag   <= '0;
      air_done  <= 1'b0;
      air_left  <= 1'b0;
      acq_abort <= 1'b0;
    end else begin
      air_done  <= 1'b0;
      air_left  <= 1'b0;
      acq_abort <= 1'b0;
      if (air_close && air_cause != CAUSE_ACQ_TIMEOUT && air_cause != CAUSE_PREEMPTED) begin
        air_done  <= 1'b1;
        acq_abort <= !boundary_seen[air_tag];
      end else if (air_leave && !air_close) begin
        air_done <= 1'b1;
        air_left <= 1'b1;
      end
      if (take) begin
        on_air  <= 1'b1;
        air_tag <= new_tag;
      end else if (air_close || air_leave) begin
        on_air <= 1'b0;
      end
    end
  end

  // Fine boundary to the window unit with the tag
  logic boundary_take;

  assign boundary_take = boundary_valid && on_air && open[air_tag] && !boundary_seen[air_tag] &&
      !close[air_tag];

  always_ff @(posedge clk) begin
    if (!rst_n) boundary.valid <= 1'b0;
    else boundary.valid <= boundary_take;
  end

  always_ff @(posedge clk) begin
    if (boundary_take) begin
      boundary.tag  <= air_tag;
      boundary.data <= boundary_index;
    end
  end

  // Header result
  logic header_take;
  logic header_ok;

  assign header_take = hdr_result.valid && open[hdr_result.tag] && !header_seen[hdr_result.tag];
  assign header_ok   = header_take && result.crc_ok && result.supported && !close[hdr_result.tag];

  // Parameters, sent once the header is good
  always_ff @(posedge clk) begin
    if (!rst_n) pkt.param_valid <= 1'b0;
    else pkt.param_valid <= header_ok;
  end

  always_ff @(posedge clk) begin
    if (header_ok) begin
      pkt.param_tag <= hdr_result.tag;
      pkt.param.length <= result.fields.length;
      pkt.param.mcs <= result.fields.mcs[2:0];
      pkt.param.nss_m1 <= result.fields.nss_m1;
      pkt.param.short_gi <= result.fields.short_gi;
      pkt.param.beamformed <= result.fields.beamformed;
      pkt.param.seed <= result.fields.seed;
      pkt.param.num_sym <= hdr_num_sym;
      pkt.param.num_ltf <= hdr_num_ltf;
      pkt.param.narrow <= entry_cfg[hdr_result.tag].narrow;
    end
  end

  // Watchdog
  logic [MAX_PACKETS-1:0] watchdog_stop;
  logic [TAG_W-1:0] watchdog_tag;

  assign watchdog_stop = ~open | close;

  dvr_pkt_ctrl_watchdog u_watchdog (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (boundary_take),
      .start_tag      (air_tag),
      .header_valid   (header_ok),
      .header_tag     (hdr_result.tag),
      .header_num_sym (hdr_num_sym),
      .header_num_ltf (hdr_num_ltf),
      .header_short_gi(result.fields.short_gi),
      .narrow         (entry_cfg[watchdog_tag].narrow),
      .margin         (entry_cfg[watchdog_tag].watchdog_margin),
      .config_tag     (watchdog_tag),
      .stop           (watchdog_stop),
      .expired        (expired)
  );

  // SINR in quarter dB
  logic sinr_db_valid;
  logic [TAG_W-1:0] sinr_db_tag;
  logic [STREAM_W-1:0] sinr_db_stream;
  logic [7:0] sinr_db;

  dvr_pkt_ctrl_sinr #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_sinr (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (sinr_valid),
      .in_tag    (sinr_tag),
      .in_sinr   (sinr_mean),
      .out_valid (sinr_db_valid),
      .out_tag   (sinr_db_tag),
      .out_stream(sinr_db_stream),
      .out_db    (sinr_db)
  );

  // Flags per entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy           <= '0;
      open           <= '0;
      flush_pending  <= '0;
      record_pending <= '0;
      boundary_seen  <= '0;
      header_seen    <= '0;
      header_good    <= '0;
      pay_checked    <= '0;
      pay_crc_ok     <= '0;
      acq_freq_seen  <= '0;
      figure_seen    <= '0;
    end else begin
      for (int e = 0; e < MAX_PACKETS; e++) begin
        if (take && new_tag == TAG_W'(e)) begin
          busy[e]           <= 1'b1;
          open[e]           <= 1'b1;
          flush_pending[e]  <= 1'b0;
          record_pending[e] <= 1'b0;
          boundary_seen[e]  <= 1'b0;
          header_seen[e]    <= 1'b0;
          header_good[e]    <= 1'b0;
          pay_checked[e]    <= 1'b0;
          pay_crc_ok[e]     <= 1'b0;
          acq_freq_seen[e]  <= 1'b0;
          figure_seen[e]    <= 1'b0;
        end else begin
          if (written.valid && written.tag == TAG_W'(e)) busy[e] <= 1'b0;
          if (close[e]) begin
            open[e]           <= 1'b0;
            record_pending[e] <= 1'b1;
            flush_pending[e]  <= close_cause[e] != CAUSE_NONE;
          end else begin
            if (flush_issue && flush_pick == TAG_W'(e)) flush_pending[e] <= 1'b0;
            if (record_issue && record_pick == TAG_W'(e)) record_pending[e] <= 1'b0;
          end
          if (boundary_take && air_tag == TAG_W'(e)) boundary_seen[e] <= 1'b1;
          if (header_take && hdr_result.tag == TAG_W'(e)) begin
            header_seen[e] <= 1'b1;
            header_good[e] <= header_ok;
          end
          if (close[e] && close_cause[e] == CAUSE_NONE) begin
            pay_checked[e] <= 1'b1;
            pay_crc_ok[e]  <= pay_done.data[BYTES_W];
          end
          if (nco_update && on_air && air_tag == TAG_W'(e) && open[e] && !header_seen[e]) begin
            acq_freq_seen[e] <= 1'b1;
          end
          if (figure_valid && figure_tag == TAG_W'(e) && open[e]) figure_seen[e] <= 1'b1;
        end
      end
    end
  end

  // Fields per entry
  always_ff @(posedge clk) begin
    if (snapshot_load) entry_cfg[snapshot_tag] <= snapshot;

    for (int e = 0; e < MAX_PACKETS; e++) begin
      if (take && new_tag == TAG_W'(e)) begin
        entry_cause[e]     <= CAUSE_NONE;
        entry_seq[e]       <= seq;
        entry_time[e]      <= cycle;
        entry_gain[e]      <= det_gain;
        entry_rssi[e]      <= det_rssi;
        entry_fields[e]    <= '0;
        entry_crc_ok[e]    <= 1'b0;
        entry_num_sym[e]   <= '0;
        entry_data_syms[e] <= '0;
        entry_bytes[e]     <= '0;
        entry_acq_freq[e]  <= '0;
        entry_cfo[e]       <= '0;
        entry_sco[e]       <= '0;
        entry_slips[e]     <= '0;
        entry_sinr[e]      <= '0;
      end else begin
        if (close[e]) entry_cause[e] <= close_cause[e];
        if (header_take && hdr_result.tag == TAG_W'(e)) begin
          entry_fields[e]  <= result.fields;
          entry_crc_ok[e]  <= result.crc_ok;
          entry_num_sym[e] <= hdr_num_sym;
        end
        if (data_window.valid && data_window.tag == TAG_W'(e) && open[e]) begin
          entry_data_syms[e] <= entry_data_syms[e] + 1'b1;
        end
        if (close[e] && close_cause[e] == CAUSE_NONE) begin
          entry_bytes[e] <= pay_done.data[BYTES_W-1:0];
        end
        if (nco_update && on_air && air_tag == TAG_W'(e) && open[e] && !header_seen[e]) begin
          entry_acq_freq[e] <= nco_freq;
        end
        if (figure_valid && figure_tag == TAG_W'(e) && open[e]) begin
          entry_cfo[e]   <= figure_cfo;
          entry_sco[e]   <= figure_sco;
          entry_slips[e] <= figure_slips;
        end
        // Header symbols report the legacy rows before the header result,
        // which is no stream SINR of the packet
        if (sinr_db_valid && sinr_db_tag == TAG_W'(e) && open[e] && header_good[e]) begin
          entry_sinr[e][sinr_db_stream] <= sinr_db;
        end
      end
    end
  end

  // Flush issue, one tag per cycle

  always_comb begin
    flush_issue = 1'b0;
    flush_pick  = '0;
    for (int e = MAX_PACKETS - 1; e >= 0; e--) begin
      if (flush_pending[e]) begin
        flush_issue = 1'b1;
        flush_pick  = TAG_W'(e);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pkt.flush_valid <= 1'b0;
    else pkt.flush_valid <= flush_issue;
  end

  always_ff @(posedge clk) begin
    if (flush_issue) pkt.flush_tag <= flush_pick;
  end

  // Record issue, once its flush has gone out

  always_comb begin
    record_issue = 1'b0;
    record_pick  = '0;
    for (int e = MAX_PACKETS - 1; e >= 0; e--) begin
      if (record_pending[e] && !flush_pending[e]) begin
        record_issue = 1'b1;
        record_pick  = TAG_W'(e);
      end
    end
  end

  // Record assembly
  record_t assembled;
  logic signed [FREQ_W:0] cfo_sum;
  logic [MAX_STREAMS-1:0] streams_used;
  cause_e pick_cause;
  logic pick_header;

  assign pick_cause  = entry_cause[record_pick];
  assign pick_header = header_seen[record_pick];

  always_comb begin
    for (int s = 0; s < MAX_STREAMS; s++) begin
      streams_used[s] = header_good[record_pick] && s < NUM_STREAMS &&
          s <= int'(entry_fields[record_pick].nss_m1);
    end
    cfo_sum = (acq_freq_seen[record_pick] ? (FREQ_W + 1)'(entry_acq_freq[record_pick]) : '0) +
        (figure_seen[record_pick] ? (FREQ_W + 1)'(entry_cfo[record_pick]) : '0);

    assembled = '0;
    assembled.w0.mark = RECORD_MARK;
    assembled.w0.seq = entry_seq[record_pick];
    assembled.w0.cause = pick_cause;
    assembled.w0.hdr_crc_ok = pick_header && entry_crc_ok[record_pick];
    assembled.w0.pay_crc_checked = pay_checked[record_pick];
    assembled.w0.pay_crc_ok = pay_checked[record_pick] && pay_crc_ok[record_pick];
    assembled.det_time = entry_time[record_pick];
    if (pick_header) assembled.header = 32'(entry_fields[record_pick]);
    assembled.w3.bytes = entry_bytes[record_pick];
    assembled.w3.data_syms = 16'(entry_data_syms[record_pick]);
    for (int c = 0; c < MAX_CHAINS; c++) begin
      if (c < NUM_CHAINS && entry_cfg[record_pick].chain_mask[c]) begin
        assembled.rssi[c] = entry_rssi[record_pick][c];
      end else begin
        assembled.rssi[c] = RSSI_ABSENT;
      end
    end
    for (int s = 0; s < MAX_STREAMS; s++) begin
      if (streams_used[s]) assembled.sinr[s] = entry_sinr[record_pick][s];
    end
    assembled.cfo = 32'(cfo_sum);
    assembled.w7.sco = entry_sco[record_pick];
    assembled.w7.slips = entry_slips[record_pick];
    assembled.w7.gain = entry_gain[record_pick];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) record_valid <= 1'b0;
    else record_valid <= record_issue;
  end

  always_ff @(posedge clk) begin
    if (record_issue) begin
      record_tag <= record_pick;
      record     <= assembled;
    end
  end

  // FFT overflows, two pipelines can end a burst in the same cycle
  logic [1:0] overflow_backlog;
  logic [1:0] overflow_new;

  always_comb begin
    overflow_new = '0;
    for (int p = 0; p < NUM_PIPES; p++) overflow_new = overflow_new + 2'(fft_overflow[p]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) overflow_backlog <= '0;
    else overflow_backlog <= overflow_backlog + overflow_new - 2'(overflow_backlog != '0);
  end

  // Register block events
  /* verilator lint_off UNUSEDSIGNAL */  // the counters need only the cause and flags
  record_w0_t done_w0;
  /* verilator lint_on UNUSEDSIGNAL */

  assign done_w0 = record_w0_t'(written.data);

  assign stat.detect = take;
  assign stat.cnt_det = take;
  assign stat.cnt_lost_det = lost_det;
  assign stat.irq_lost_det = lost_det;
  assign stat.cnt_long_plateau = long_plateau;

  assign stat.cnt_record = written.valid;
  assign stat.cnt_acq_timeout = written.valid && done_w0.cause == CAUSE_ACQ_TIMEOUT;
  assign stat.cnt_hdr_crc = written.valid && done_w0.cause == CAUSE_HDR_CRC;
  assign stat.cnt_unsupported = written.valid && done_w0.cause == CAUSE_UNSUPPORTED;
  assign stat.cnt_preempt = written.valid && done_w0.cause == CAUSE_PREEMPTED;
  assign stat.cnt_sig_lost = written.valid && done_w0.cause == CAUSE_SIGNAL_LOST;
  assign stat.cnt_pkt_timeout = written.valid && done_w0.cause == CAUSE_PKT_TIMEOUT;
  assign stat.cnt_disabled = written.valid && done_w0.cause == CAUSE_DISABLED;
  assign stat.cnt_internal = written.valid && done_w0.cause == CAUSE_INTERNAL;
  assign stat.cnt_pay_crc = written.valid && done_w0.pay_crc_checked && !done_w0.pay_crc_ok;
  assign stat.cnt_trunc = written.valid && done_w0.truncated;
  assign stat.irq_record = written.valid;
  assign stat.irq_hdr_crc = stat.cnt_hdr_crc;
  assign stat.irq_pay_crc = stat.cnt_pay_crc;
  assign stat.irq_abort = written.valid && done_w0.cause != CAUSE_NONE &&
      done_w0.cause != CAUSE_HDR_CRC;
  assign stat.irq_truncated = stat.cnt_trunc;

  assign stat.cnt_drop = drop_inc;
  assign stat.irq_dropped = drop_inc;
  assign stat.cnt_sat = MAX_CHAINS'(sat_inc);
  assign stat.cnt_fft_ovf = overflow_backlog != '0;
  assign stat.irq_fft_overflow = overflow_backlog != '0;

  assign stat.armed = cfg.enable && |cfg.chain_mask[NUM_CHAINS-1:0] && !on_air && room;
  assign stat.on_air = on_air;
  assign stat.in_flight = 3'(in_flight);
  assign stat.gain = gain;
  assign stat.out_words = out_words;

endmodule
