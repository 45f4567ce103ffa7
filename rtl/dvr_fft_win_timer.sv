// Symbol timer of the window buffer. From the fine boundary on we step
// through the packet's windows in sample indices and push each one to the
// read queue once its last sample is in the buffer, and windows after S1
// wait for the packet parameters. A missing FD slot or a stale window stops
// the packet with an overrun event, and a flush or a restart of the sample
// count stops it without one.
module dvr_fft_win_timer
  import dvr_pkg::*;
#(
    localparam int INDEX_W = 16,
    localparam int ADDR_W  = 8
) (
    input logic clk,
    input logic rst_n,

    // Sample count restart
    input  logic             index_clear,
    output logic             restart_drop,
    output logic [TAG_W-1:0] restart_drop_tag,

    // Buffer fill
    input logic               sample_valid,
    input logic [INDEX_W-1:0] write_index,

    // Packet control
    input logic                     boundary_valid,
    input logic       [  TAG_W-1:0] boundary_tag,
    input logic       [INDEX_W-1:0] boundary_index,
    input logic                     param_valid,
    input logic       [  TAG_W-1:0] param_tag,
    /* verilator lint_off UNUSEDSIGNAL */  // only the training, guard and symbol counts matter here
    input pkt_param_t               param,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     flush_valid,
    input logic       [  TAG_W-1:0] flush_tag,

    // Slips
    input  logic             slip_request_valid,
    input  logic [TAG_W-1:0] slip_request_tag,
    input  logic             slip_request_insert,
    output logic             slip_valid,
    output logic             slip_insert,
    input  logic             slip_ack,

    // Level pass
    input  logic             readers_idle,
    output logic             level_start,
    input  logic             level_done,
    input  logic [EXP_W-1:0] level_exponent,

    // Read queue
    input  logic                    queue_full,
    input  logic                    fd_slot_free,
    output logic                    push,
    output logic       [ADDR_W-1:0] push_base,
    output burst_tag_t              push_tag,
    output logic       [ EXP_W-1:0] push_exponent,

    // Overrun
    output logic             overrun_valid,
    output logic [TAG_W-1:0] overrun_tag,
    output logic [      1:0] overrun_reason,

    // Timer position
    output logic [INDEX_W-1:0] window_start,
    output logic [        4:0] guard_before,
    output logic               placing
);

  localparam int GAP_W = 5;
  localparam logic signed [INDEX_W-1:0] STALE_FILL = 200;
  localparam logic [INDEX_W-1:0] SLIP_LEAD = 3;
  localparam logic [1:0] REASON_FD_SLOT = 2'd1;
  localparam logic [1:0] REASON_STALE = 2'd2;

  typedef enum logic [2:0] {
    IDLE,
    LEVEL_WAIT,
    LEVEL,
    PLACE,
    PARAM_WAIT
  } state_e;

  state_e                    state;
  logic        [  TAG_W-1:0] tag;
  sym_kind_e                 kind;
  logic        [  SYM_W-1:0] index;
  logic signed [ SLIP_W-1:0] slips;
  logic        [  EXP_W-1:0] legacy_exponent;
  logic                      param_known;
  logic        [        2:0] num_ltf;
  logic        [  SYM_W-1:0] num_sym;
  logic                      short_gi;
  logic                      slip_pending;
  logic                      slip_raised;
  logic                      slip_due;
  logic        [        1:0] left_air;
  logic        [INDEX_W-1:0] fill;
  logic        [INDEX_W-1:0] lead;
  logic                      complete;
  logic                      stale;
  logic                      flush_hit;
  logic                      fd_missing;
  logic                      last_window;
  logic                      next_known;
  sym_kind_e                 next_kind;
  logic        [  SYM_W-1:0] next_index;
  logic        [  GAP_W-1:0] next_gap;
  logic        [  GAP_W-1:0] data_gap;

  // Window fill, counting a sample arriving in this cycle
  assign fill = write_index + INDEX_W'(sample_valid) - window_start;
  assign complete = !fill[INDEX_W-1] && (fill >= INDEX_W'(FFT_SIZE));
  assign stale = $signed(fill) >= STALE_FILL;
  assign flush_hit = flush_valid && (flush_tag == tag) && (state != IDLE);
  assign fd_missing = (state == PLACE) && complete && !queue_full && !fd_slot_free;
  assign placing = (state == PLACE) || (state == PARAM_WAIT);
  assign data_gap = short_gi ? GAP_W'(GI_SHORT) : GAP_W'(GI_LONG);

  // Next window after the current one
  always_comb begin
    next_known  = 1'b1;
    next_kind   = kind;
    next_index  = index + 1'b1;
    next_gap    = GAP_W'(GI_LONG);
    last_window = 1'b0;
    case (kind)
      SYM_T1: begin
        next_kind  = SYM_T2;
        next_index = '0;
        next_gap   = '0;
      end
      SYM_T2: begin
        next_kind  = SYM_HDR;
        next_index = '0;
      end
      SYM_HDR: begin
        if (index != '0) begin
          next_kind  = SYM_TRAIN;
          next_index = '0;
        end
      end
      SYM_TRAIN: begin
        next_known = param_known;
        if (param_known && (SYM_W'(num_ltf) == index + 1'b1)) begin
          next_kind = SYM_DATA;
          next_index = '0;
          next_gap = data_gap;
          last_window = (num_sym == '0);
        end
      end
      default: begin
        next_gap = data_gap;
        last_window = (num_sym == index + 1'b1);
      end
    endcase
  end

  assign push = (state == PLACE) && complete && !queue_full && fd_slot_free && !flush_hit
                && !index_clear;
  assign push_base = window_start[ADDR_W-1:0];
  assign push_tag = '{tag: tag, kind: kind, index: index, chain: '0, slips: slips};
  assign push_exponent = (kind == SYM_TRAIN || kind == SYM_DATA) ? legacy_exponent + 1'b1
                                                                   : legacy_exponent;
  assign level_start = (state == LEVEL_WAIT) && complete && readers_idle && !flush_hit
                       && !index_clear;

  // A count restart closes the packet on air, which is the one being placed
  // or one whose last window was queued in the two cycles before. Packet
  // control flushes it about two cycles later, so we drop its queued windows
  // at once.
  always_ff @(posedge clk) begin
    if (!rst_n) left_air <= '0;
    else left_air <= {left_air[0], push && last_window};
  end

  assign restart_drop = index_clear && ((state != IDLE) || (left_air != '0));
  assign restart_drop_tag = tag;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      tag <= '0;
      kind <= SYM_T1;
      index <= '0;
      slips <= '0;
      window_start <= '0;
      guard_before <= '0;
      legacy_exponent <= '0;
      param_known <= 1'b0;
      num_ltf <= '0;
      num_sym <= '0;
      short_gi <= 1'b0;
      overrun_valid <= 1'b0;
      overrun_tag <= '0;
      overrun_reason <= '0;
    end else begin
      overrun_valid <= 1'b0;

      if (index_clear) begin
        state <= IDLE;
      end else if (boundary_valid) begin
        state <= LEVEL_WAIT;
        tag <= boundary_tag;
        kind <= SYM_T1;
        index <= '0;
        slips <= '0;
        window_start <= boundary_index;
        guard_before <= '0;
        param_known <= 1'b0;
      end else if (flush_hit) begin
        state <= IDLE;
      end else begin
        case (state)
          LEVEL_WAIT: begin
            if (level_start) state <= LEVEL;
          end
          LEVEL: begin
            if (level_done) begin
              legacy_exponent <= level_exponent;
              state <= PLACE;
            end
          end
          PLACE: begin
            if (push) begin
              kind <= next_kind;
              index <= next_index;
              guard_before <= next_gap;
              if (last_window) begin
                state <= IDLE;
              end else if (next_known) begin
                window_start <= window_start + INDEX_W'(FFT_SIZE) + INDEX_W'(next_gap);
              end else begin
                window_start <= window_start + INDEX_W'(FFT_SIZE);
                state <= PARAM_WAIT;
              end
            end else if (fd_missing || stale) begin
              state <= IDLE;
              overrun_valid <= 1'b1;
              overrun_tag <= tag;
              overrun_reason <= fd_missing ? REASON_FD_SLOT : REASON_STALE;
            end
          end
          PARAM_WAIT: begin
            // The guard start is held here, so stale also covers a late header
            if (param_known) begin
              if (SYM_W'(num_ltf) == index) begin
                kind <= SYM_DATA;
                index <= '0;
                guard_before <= data_gap;
                window_start <= window_start + INDEX_W'(data_gap);
              end else begin
                window_start <= window_start + INDEX_W'(GI_LONG);
              end
              state <= PLACE;
            end else if (stale) begin
              state <= IDLE;
              overrun_valid <= 1'b1;
              overrun_tag <= tag;
              overrun_reason <= REASON_STALE;
            end
          end
          default: ;
        endcase
      end

      if (param_valid && (param_tag == tag) && (state != IDLE) && !boundary_valid) begin
        param_known <= 1'b1;
        num_ltf <= param.num_ltf;
        num_sym <= param.num_sym;
        short_gi <= param.short_gi;
      end

      if (slip_valid && slip_ack && !boundary_valid) begin
        slips <= slip_insert ? slips - 1'b1 : slips + 1'b1;
      end
    end
  end

  // Slips wait for the next guard. The set taken with the acknowledge is at
  // most one ahead of write_index, so we keep SLIP_LEAD samples clear of the
  // next window. A raised request holds until its acknowledge, across a flush
  // too, because the front end may take it in any cycle. Only a count restart
  // withdraws it, in the cycle in which the front end restarts as well.
  assign lead = window_start - write_index;
  assign slip_due = slip_pending && (state == PLACE) && !flush_hit && (guard_before != '0)
                    && (lead >= SLIP_LEAD) && (lead <= INDEX_W'(guard_before));
  assign slip_valid = !index_clear && (slip_raised || slip_due);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slip_pending <= 1'b0;
      slip_raised  <= 1'b0;
      slip_insert  <= 1'b0;
    end else if (index_clear || (slip_valid && slip_ack)) begin
      slip_pending <= 1'b0;
      slip_raised  <= 1'b0;
    end else if (slip_valid) begin
      slip_raised <= 1'b1;
    end else if (boundary_valid || flush_hit || (state == IDLE)) begin
      slip_pending <= 1'b0;
    end else if (slip_request_valid && (slip_request_tag == tag) && !slip_pending) begin
      slip_pending <= 1'b1;
      slip_insert  <= slip_request_insert;
    end
  end

endmodule
