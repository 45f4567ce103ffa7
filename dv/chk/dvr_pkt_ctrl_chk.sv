// Packet control checks: one record per detection, order, flush before record, re-arm time
module dvr_pkt_ctrl_chk
  import dvr_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                enable,
    input logic                det_valid,
    input logic                reserve_valid,
    input logic    [TAG_W-1:0] reserve_tag,
    input logic                room,
    input logic                space_ok,
    input logic                record_valid,
    input logic    [TAG_W-1:0] record_tag,
    /* verilator lint_off UNUSEDSIGNAL */  // only word 0 has rules here
    input record_t             record,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                written_valid,
    input logic    [TAG_W-1:0] written_tag,
    input logic                flush_valid,
    input logic    [TAG_W-1:0] flush_tag,
    input logic                param_valid,
    input logic    [TAG_W-1:0] param_tag,
    input logic                boundary_valid,
    input logic    [TAG_W-1:0] boundary_tag,
    input logic                air_close,
    input cause_e              air_cause,
    input logic                air_done,
    input logic    [      2:0] in_flight,
    input logic                take,
    input logic                on_air,
    input logic                armed,
    input logic                chains_on
);

  // Re-arm must happen within 2 us, 120 cycles at 60 MHz
  localparam int REARM_CYCLES = 120;

  // Scoreboard of tags from detection to record
  logic [MAX_PACKETS-1:0] outstanding;
  logic [MAX_PACKETS-1:0] recorded;
  logic [MAX_PACKETS-1:0] flushed;
  logic [MAX_PACKETS-1:0] params;
  logic [TAG_W-1:0] head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      recorded    <= '0;
      flushed     <= '0;
      params      <= '0;
      head        <= '0;
    end else begin
      if (written_valid) begin
        outstanding[written_tag] <= 1'b0;
        head <= head + 1'b1;
      end
      if (record_valid) recorded[record_tag] <= 1'b1;
      if (flush_valid) flushed[flush_tag] <= 1'b1;
      if (param_valid) params[param_tag] <= 1'b1;
      if (reserve_valid) begin
        outstanding[reserve_tag] <= 1'b1;
        recorded[reserve_tag]    <= 1'b0;
        flushed[reserve_tag]     <= 1'b0;
        params[reserve_tag]      <= 1'b0;
      end
    end
  end

  // Re-arm timer after an abort of the packet on air
  int   rearm_wait;
  logic abort;

  assign abort = air_close && air_cause != CAUSE_NONE && air_cause != CAUSE_ACQ_TIMEOUT &&
      air_cause != CAUSE_PREEMPTED;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rearm_wait <= 0;
    end else if (abort) begin
      rearm_wait <= 1;
    end else if (rearm_wait != 0) begin
      if (room || !space_ok || !enable || 32'(in_flight) == MAX_PACKETS) rearm_wait <= 0;
      else rearm_wait <= rearm_wait + 1;
    end
  end

  a_flush_once :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |-> !flushed[flush_tag])
  else $error("second flush of tag %0d", flush_tag);

  // After any abort that brings no new packet, the detector is armed in the next
  // cycle unless disabled, out of record space or out of table entries
  logic abort_any;
  logic blocked;

  assign abort_any = air_close && air_cause != CAUSE_NONE && air_cause != CAUSE_PREEMPTED && !take;
  assign blocked   = !enable || !chains_on || !space_ok || 32'(in_flight) == MAX_PACKETS;

  a_armed_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort_any |=> !on_air && (armed || blocked))
  else $error("detector not armed after an abort");

  a_det_taken :
  assert property (@(posedge clk) disable iff (!rst_n) det_valid |-> reserve_valid)
  else $error("detection not taken");

  a_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_valid |-> !outstanding[reserve_tag])
  else $error("entry %0d taken while in use", reserve_tag);

  a_record_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid |-> outstanding[record_tag] && !recorded[record_tag])
  else $error("record of tag %0d without detection or twice", record_tag);

  a_written_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      written_valid |-> written_tag == head && recorded[written_tag])
  else $error("record of tag %0d written out of detection order", written_tag);

  a_flush_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && record.w0.cause != CAUSE_NONE |-> flushed[record_tag])
  else $error("record of tag %0d before its flush", record_tag);

  a_no_flush_normal :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && record.w0.cause == CAUSE_NONE |-> !flushed[record_tag])
  else $error("normal record of tag %0d was flushed", record_tag);

  a_param_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      param_valid |-> outstanding[param_tag] && !params[param_tag])
  else $error("parameters of tag %0d twice", param_tag);

  // No unit is started on a tag in or after the cycle of its flush
  a_param_before_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      param_valid |-> !flushed[param_tag] && !(flush_valid && flush_tag == param_tag))
  else $error("parameters of tag %0d at or after its flush", param_tag);

  a_boundary_before_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary_valid |-> !flushed[boundary_tag] && !(flush_valid && flush_tag == boundary_tag))
  else $error("boundary of tag %0d at or after its flush", boundary_tag);

  a_mark :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> record.w0.mark == RECORD_MARK)
  else $error("record without mark");

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(in_flight) == $countones(outstanding))
  else $error("in-flight count %0d", in_flight);

  a_air_done :
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> air_done)
  else $error("abort without air_done");

  a_rearm :
  assert property (@(posedge clk) disable iff (!rst_n) rearm_wait < REARM_CYCLES)
  else $error("detection not re-armed within 2 us of an abort");

  // Every detection closes and yields its record. We read the boundary, the
  // snapshot, the header parameters and the close flags by name in the bound
  // unit, so the port list stays as it is. The acquisition timeout closes a
  // packet without a boundary in its own cycle, the watchdog closes one with a
  // boundary by its limit plus 2 cycles, and the record follows a close within
  // 6 cycles when all four tags close together.
  localparam int CLOSE_RECORD_CYCLES = 6;
  localparam int LIMIT_SLACK = 1200;
  localparam int PREAMBLE_SAMPLES = 288;

  logic [MAX_PACKETS-1:0] started;
  int since_start[MAX_PACKETS];
  int since_close[MAX_PACKETS];
  int limit_samples[MAX_PACKETS];
  logic [MAX_PACKETS-1:0] narrow;
  logic [7:0] margin[MAX_PACKETS];
  logic snapshot_next;
  logic [TAG_W-1:0] snapshot_tag;

  function automatic int limit_of(input int samples, input logic narrow_mode);
    return samples * (narrow_mode ? 6 : 3) + LIMIT_SLACK;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= '0;
      snapshot_next <= 1'b0;
      for (int t = 0; t < MAX_PACKETS; t++) begin
        since_start[t] <= 0;
        since_close[t] <= 0;
      end
    end else begin
      snapshot_next <= reserve_valid;
      if (reserve_valid) snapshot_tag <= reserve_tag;
      if (snapshot_next) begin
        narrow[snapshot_tag] <= dvr_pkt_ctrl.snapshot.narrow;
        margin[snapshot_tag] <= dvr_pkt_ctrl.snapshot.watchdog_margin;
        limit_samples[snapshot_tag] <= PREAMBLE_SAMPLES + 80 * int'(dvr_pkt_ctrl.snapshot.watchdog_margin);
      end
      if (param_valid) begin
        limit_samples[param_tag] <= PREAMBLE_SAMPLES + 80 * int'(margin[param_tag]) +
            80 * int'(dvr_pkt_ctrl.pkt.param.num_ltf) +
            int'(dvr_pkt_ctrl.pkt.param.num_sym) * (dvr_pkt_ctrl.pkt.param.short_gi ? 72 : 80);
      end
      for (int t = 0; t < MAX_PACKETS; t++) begin
        if (reserve_valid && reserve_tag == TAG_W'(t)) begin
          started[t] <= 1'b0;
          since_start[t] <= 0;
          since_close[t] <= 0;
        end else begin
          if (dvr_pkt_ctrl.boundary_take && dvr_pkt_ctrl.air_tag == TAG_W'(t)) begin
            started[t] <= 1'b1;
            since_start[t] <= 1;
          end else if (started[t]) begin
            since_start[t] <= since_start[t] + 1;
          end
          if (dvr_pkt_ctrl.open[t] && dvr_pkt_ctrl.close[t]) since_close[t] <= 1;
          else if (record_valid && record_tag == TAG_W'(t)) since_close[t] <= 0;
          else if (since_close[t] != 0) since_close[t] <= since_close[t] + 1;
        end
      end
    end
  end

  a_timeout_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      on_air && dvr_pkt_ctrl.acq_timeout && !started[dvr_pkt_ctrl.air_tag] |-> air_close)
  else $error("acquisition timeout left packet %0d open", dvr_pkt_ctrl.air_tag);

  for (genvar t = 0; t < MAX_PACKETS; t++) begin : g_close
    a_watchdog_closes :
    assert property (@(posedge clk) disable iff (!rst_n)
        dvr_pkt_ctrl.open[t] && started[t] |->
        since_start[t] <= limit_of(
        limit_samples[t], narrow[t]
    ) + 2)
    else $error("packet %0d open %0d cycles after its boundary", t, since_start[t]);

    a_record_follows :
    assert property (@(posedge clk) disable iff (!rst_n) since_close[t] <= CLOSE_RECORD_CYCLES)
    else $error("no record of tag %0d %0d cycles after its close", t, since_close[t]);
  end

endmodule

bind dvr_pkt_ctrl dvr_pkt_ctrl_chk u_dvr_pkt_ctrl_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (cfg.enable),
    .det_valid     (det_valid),
    .reserve_valid (reserve_valid),
    .reserve_tag   (reserve_tag),
    .room          (room),
    .space_ok      (space_ok),
    .record_valid  (record_valid),
    .record_tag    (record_tag),
    .record        (record),
    .written_valid (written.valid),
    .written_tag   (written.tag),
    .flush_valid   (pkt.flush_valid),
    .flush_tag     (pkt.flush_tag),
    .param_valid   (pkt.param_valid),
    .param_tag     (pkt.param_tag),
    .boundary_valid(boundary.valid),
    .boundary_tag  (boundary.tag),
    .air_close     (air_close),
    .air_cause     (air_cause),
    .air_done      (air_done),
    .in_flight     (stat.in_flight),
    .take          (take),
    .on_air        (on_air),
    .armed         (stat.armed),
    .chains_on     (|cfg.chain_mask[NUM_CHAINS-1:0])
);
