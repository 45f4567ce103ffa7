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

endmodule

bind dvr_pkt_ctrl dvr_pkt_ctrl_chk u_dvr_pkt_ctrl_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .enable       (cfg.enable),
    .det_valid    (det_valid),
    .reserve_valid(reserve_valid),
    .reserve_tag  (reserve_tag),
    .room         (room),
    .space_ok     (space_ok),
    .record_valid (record_valid),
    .record_tag   (record_tag),
    .record       (record),
    .written_valid(written.valid),
    .written_tag  (written.tag),
    .flush_valid  (pkt.flush_valid),
    .flush_tag    (pkt.flush_tag),
    .param_valid  (pkt.param_valid),
    .param_tag    (pkt.param_tag),
    .air_close    (air_close),
    .air_cause    (air_cause),
    .air_done     (air_done),
    .in_flight    (stat.in_flight),
    .take         (take),
    .on_air       (on_air),
    .armed        (stat.armed),
    .chains_on    (|cfg.chain_mask[NUM_CHAINS-1:0])
);
