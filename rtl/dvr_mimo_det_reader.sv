// FD-buffer reader of the detector. Header and data slots are queued in
// completion order next to the tracker's phase and ramp strobes, and once the
// head slot has its strobe we read its 48 data subcarriers in order, releasing
// the slot on the last read. The vectors wait in a short FIFO with everything
// the detector needs, so the next slot can be read while it drains.
module dvr_mimo_det_reader
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS = MAX_CHAINS
) (
    input logic clk,
    input logic rst_n,

    dvr_event_if.dst   slot_done,
    dvr_fdrd_if.reader fd_rd,
    dvr_pkt_if.unit    pkt,

    input logic                    corr_valid,
    input logic      [  TAG_W-1:0] corr_tag,
    input sym_kind_e               corr_kind,
    input logic      [  SYM_W-1:0] corr_index,
    input logic      [PHASE_W-1:0] corr_phase,
    input logic      [PHASE_W-1:0] corr_ramp,

    output logic                         vec_valid,
    input  logic                         vec_ready,
    output bin_t        [NUM_CHAINS-1:0] vec_data,
    output logic        [  SC_IDX_W-1:0] vec_subcarrier,
    output logic                         vec_last,
    output logic        [     TAG_W-1:0] vec_tag,
    output logic                         vec_legacy,
    output logic        [  STREAM_W-1:0] vec_nss_m1,
    output modulation_e                  vec_modulation,
    output logic        [   PHASE_W-1:0] vec_phase,
    output logic        [   PHASE_W-1:0] vec_ramp
);

  localparam int SLOT_W = 3;
  localparam int QUEUE_DEPTH = 8;
  localparam int READ_LATENCY = 2;
  localparam int VEC_DEPTH = 4;
  localparam int VEC_COUNT_W = $clog2(VEC_DEPTH + 1);

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    sym_kind_e         kind;
    logic [SYM_W-1:0]  index;
  } slot_entry_t;

  typedef struct packed {
    logic [SLOT_W-1:0]        slot;
    logic [TAG_W-1:0]         tag;
    sym_kind_e                kind;
    logic [SYM_W-1:0]         index;
    logic signed [SLIP_W-1:0] slips;
    logic [EXP_W-1:0]         exponent;
  } announce_t;

  typedef struct packed {
    sym_kind_e          kind;
    logic [SYM_W-1:0]   index;
    logic [PHASE_W-1:0] phase;
    logic [PHASE_W-1:0] ramp;
  } strobe_entry_t;

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic                legacy;
    logic [STREAM_W-1:0] nss_m1;
    modulation_e         modulation;
    logic [PHASE_W-1:0]  phase;
    logic [PHASE_W-1:0]  ramp;
  } job_t;

  typedef struct packed {
    logic [SC_IDX_W-1:0] subcarrier;
    logic                last;
    job_t                job;
  } context_t;

  typedef struct packed {
    bin_t [NUM_CHAINS-1:0] data;
    context_t              side;
  } vector_t;

  /* verilator lint_off UNUSEDSIGNAL */  // slips and exponent are the tracker's business
  announce_t announced;
  /* verilator lint_on UNUSEDSIGNAL */

  assign announced = announce_t'(slot_done.data[$bits(announce_t)-1:0]);

  // Stream count and modulation by tag
  logic [STREAM_W-1:0] nss_m1_of[MAX_PACKETS];
  modulation_e modulation_of[MAX_PACKETS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < MAX_PACKETS; t++) begin
        nss_m1_of[t] <= '0;
        modulation_of[t] <= MOD_BPSK;
      end
    end else if (pkt.param_valid) begin
      nss_m1_of[pkt.param_tag] <= pkt.param.nss_m1;
      modulation_of[pkt.param_tag] <= MCS_TABLE[pkt.param.mcs].modulation;
    end
  end

  // Completed slots
  slot_entry_t slot_in;
  slot_entry_t slot_head;
  logic [TAG_W-1:0] slot_head_tag;
  logic slot_push;
  logic slot_pop;
  logic slot_empty;
  logic slot_head_dead;
  /* verilator lint_off UNUSEDSIGNAL */  // eight entries cover every FD buffer slot
  logic slot_full;
  logic strobe_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign slot_push = slot_done.valid && (announced.kind == SYM_HDR || announced.kind == SYM_DATA);
  assign slot_in   = '{slot: announced.slot, kind: announced.kind, index: announced.index};

  dvr_tag_queue #(
      .WIDTH($bits(slot_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_slots (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (slot_push),
      .push_tag   (announced.tag),
      .push_data  (slot_in),
      .pop        (slot_pop),
      .flush_valid(pkt.flush_valid),
      .flush_tag  (pkt.flush_tag),
      .empty      (slot_empty),
      .full       (slot_full),
      .head_tag   (slot_head_tag),
      .head_data  (slot_head),
      .head_dead  (slot_head_dead)
  );

  // Phase and ramp strobes. Each belongs to a slot we still hold, so the
  // queue cannot hold more entries than the FD buffer has slots.
  strobe_entry_t strobe_in;
  strobe_entry_t strobe_head;
  logic [TAG_W-1:0] strobe_head_tag;
  logic strobe_push;
  logic strobe_pop;
  logic strobe_empty;
  logic strobe_head_dead;

  assign strobe_push = corr_valid && !(pkt.flush_valid && pkt.flush_tag == corr_tag);
  assign strobe_in   = '{kind: corr_kind, index: corr_index, phase: corr_phase, ramp: corr_ramp};

  dvr_tag_queue #(
      .WIDTH($bits(strobe_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_strobes (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (strobe_push),
      .push_tag   (corr_tag),
      .push_data  (strobe_in),
      .pop        (strobe_pop),
      .flush_valid(pkt.flush_valid),
      .flush_tag  (pkt.flush_tag),
      .empty      (strobe_empty),
      .full       (strobe_full),
      .head_tag   (strobe_head_tag),
      .head_data  (strobe_head),
      .head_dead  (strobe_head_dead)
  );

  // Job start once the head slot has its strobe
  logic slot_live;
  logic strobe_live;
  logic head_match;
  logic start;
  logic reading;
  logic job_flushed;
  logic [SLOT_W-1:0] job_slot;
  job_t job;
  logic [SC_IDX_W-1:0] read_subcarrier;
  logic read_fire;
  logic read_last;
  logic [VEC_COUNT_W-1:0] outstanding;
  logic vec_pop;

  assign slot_live = !slot_empty && !slot_head_dead &&
      !(pkt.flush_valid && pkt.flush_tag == slot_head_tag);
  assign strobe_live = !strobe_empty && !strobe_head_dead;
  assign head_match = strobe_head_tag == slot_head_tag && strobe_head.kind == slot_head.kind &&
      strobe_head.index == slot_head.index;
  assign start = !reading && slot_live && strobe_live && head_match;
  assign slot_pop = !slot_empty && (slot_head_dead || start);
  assign strobe_pop = !strobe_empty && (strobe_head_dead || start);
  assign job_flushed = pkt.flush_valid && pkt.flush_tag == job.tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading <= 1'b0;
      read_subcarrier <= '0;
    end else if (start) begin
      reading <= 1'b1;
      read_subcarrier <= '0;
    end else if (reading) begin
      if (job_flushed || (read_fire && read_last)) reading <= 1'b0;
      if (read_fire) read_subcarrier <= read_subcarrier + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      job_slot <= slot_head.slot;
      job.tag <= slot_head_tag;
      job.legacy <= slot_head.kind == SYM_HDR;
      job.nss_m1 <= slot_head.kind == SYM_HDR ? '0 : nss_m1_of[slot_head_tag];
      job.modulation <= slot_head.kind == SYM_HDR ? MOD_BPSK : modulation_of[slot_head_tag];
      job.phase <= strobe_head.phase;
      job.ramp <= strobe_head.ramp;
    end
  end

  // FD bin of a data subcarrier, k mod 64
  function automatic logic [BIN_IDX_W-1:0] bin_of(input logic [SC_IDX_W-1:0] subcarrier);
    int sc;
    logic [BIN_IDX_W-1:0] bin;
    sc = int'(subcarrier);
    if (sc < NUM_DATA_SC / 2) bin = BIN_IDX_W'(sc - 26 + int'(sc >= 5) + int'(sc >= 18));
    else bin = BIN_IDX_W'(sc - 23 + int'(sc >= 30) + int'(sc >= 43));
    return bin;
  endfunction

  // Reads, one per vector the FIFO can still take
  assign read_last = read_subcarrier == SC_IDX_W'(NUM_DATA_SC - 1);
  assign fd_rd.req_valid = reading && !job_flushed && int'(outstanding) < VEC_DEPTH;
  assign fd_rd.req_slot = job_slot;
  assign fd_rd.req_bin = bin_of(read_subcarrier);
  assign fd_rd.req_release = read_last;
  assign read_fire = fd_rd.req_valid && fd_rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + VEC_COUNT_W'(read_fire) - VEC_COUNT_W'(vec_pop);
  end

  context_t read_side[READ_LATENCY];

  always_ff @(posedge clk) begin
    read_side[0] <= '{subcarrier: read_subcarrier, last: read_last, job: job};
    for (int s = 1; s < READ_LATENCY; s++) read_side[s] <= read_side[s-1];
  end

  // Vector FIFO
  vector_t vec_in;
  vector_t vec_head;
  logic vec_out_valid;
  logic vec_drop;
  /* verilator lint_off UNUSEDSIGNAL */  // the read credit keeps the FIFO from filling
  logic vec_in_ready;
  logic vec_full;
  logic vec_empty;
  logic [VEC_COUNT_W-1:0] vec_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign vec_in.data = fd_rd.rsp_data;
  assign vec_in.side = read_side[READ_LATENCY-1];

  dvr_fifo #(
      .WIDTH  ($bits(vector_t)),
      .DEPTH  (VEC_DEPTH),
      .USE_RAM(1'b0)
  ) u_vectors (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(fd_rd.rsp_valid),
      .in_ready(vec_in_ready),
      .in_data(vec_in),
      .out_valid(vec_out_valid),
      .out_ready(vec_ready || vec_drop),
      .out_data(vec_head),
      .full(vec_full),
      .empty(vec_empty),
      .count(vec_count)
  );

  // Vectors of a flushed tag that were read before the flush are counted per
  // tag and dropped as they reach the head, because entries of other tags
  // may sit in front of them. A head whose tag is flushed in this very cycle
  // is dropped at once, so the detector never takes it.
  logic [VEC_COUNT_W-1:0] queued[MAX_PACKETS];
  logic [VEC_COUNT_W-1:0] doomed[MAX_PACKETS];

  assign vec_drop = vec_out_valid && (doomed[vec_head.side.job.tag] != '0 ||
      (pkt.flush_valid && pkt.flush_tag == vec_head.side.job.tag));
  assign vec_pop  = vec_out_valid && (vec_ready || vec_drop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < MAX_PACKETS; t++) begin
        queued[t] <= '0;
        doomed[t] <= '0;
      end
    end else begin
      for (int t = 0; t < MAX_PACKETS; t++) begin
        logic [VEC_COUNT_W-1:0] count;
        count = queued[t] + VEC_COUNT_W'(read_fire && job.tag == TAG_W'(t)) -
            VEC_COUNT_W'(vec_pop && vec_head.side.job.tag == TAG_W'(t));
        queued[t] <= count;
        if (pkt.flush_valid && pkt.flush_tag == TAG_W'(t)) doomed[t] <= count;
        else if (vec_drop && vec_head.side.job.tag == TAG_W'(t)) doomed[t] <= doomed[t] - 1'b1;
      end
    end
  end

  assign vec_valid = vec_out_valid && !vec_drop;
  assign vec_data = vec_head.data;
  assign vec_subcarrier = vec_head.side.subcarrier;
  assign vec_last = vec_head.side.last;
  assign vec_tag = vec_head.side.job.tag;
  assign vec_legacy = vec_head.side.job.legacy;
  assign vec_nss_m1 = vec_head.side.job.nss_m1;
  assign vec_modulation = vec_head.side.job.modulation;
  assign vec_phase = vec_head.side.job.phase;
  assign vec_ramp = vec_head.side.job.ramp;

endmodule
