// Pilot tracker. Header and data symbols that complete in the FD buffer are
// queued, and for each one we read the four pilot bins of every chain and
// measure the phase and drift left after our prediction. A second-order loop
// turns that into the detector's phase and ramp, the NCO frequency and slip
// requests, one symbol at a time in about 60 of the at least 216 cycles.
module dvr_track
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS  = MAX_CHAINS,
    parameter int NUM_STREAMS = MAX_STREAMS
) (
    input logic clk,
    input logic rst_n,

          dvr_event_if.dst                slot_done,
          dvr_fdrd_if.reader              fd_rd,
          dvr_chmat_if.dst                pilot_chan,
          dvr_pkt_if.unit                 pkt,
    input logic                           nco_clear,
    input logic                           figure_hold,
    input logic signed       [FREQ_W-1:0] acq_fine,

    // Phase and ramp of one symbol
    output logic                    corr_valid,
    output logic      [  TAG_W-1:0] corr_tag,
    output sym_kind_e               corr_kind,
    output logic      [  SYM_W-1:0] corr_index,
    output logic      [PHASE_W-1:0] corr_phase,
    output logic      [PHASE_W-1:0] corr_ramp,

    dvr_event_if.src slip_request,
    output logic signed [FREQ_W-1:0] nco_correction,

    // Figures for the record
    output logic                     figure_valid,
    output logic        [ TAG_W-1:0] figure_tag,
    output logic signed [FREQ_W-1:0] figure_cfo,
    output logic signed [      15:0] figure_sco,
    output logic signed [SLIP_W-1:0] figure_slips
);

  localparam int SLOT_W = 3;
  localparam int QUEUE_DEPTH = 8;
  localparam int JOB_W = 2;
  localparam int POS_W = 18;
  localparam int STEP_W = 10;
  localparam int DRIFT_FRAC = 20;
  localparam int DRIFT_W = SLIP_W + DRIFT_FRAC + 4;
  localparam int DRIFT_ERR_W = 23;
  localparam int RATE_W = 28;
  localparam int RATE_FRAC = 36;
  localparam int FREQ_EXTRA = 16;
  localparam int LOOP_FREQ_W = FREQ_W + FREQ_EXTRA;
  localparam int EXP_CH_W = CH_W + 2;
  localparam int CHAIN_IDX_W = (NUM_CHAINS > 1) ? $clog2(NUM_CHAINS) : 1;
  localparam int MULT_A_W = 28;
  localparam int MULT_B_W = 17;
  localparam int RECIP_IN_W = 27;

  // Window starts in samples from the start of T1
  localparam logic [POS_W-1:0] LEGACY_EPOCH = 32;
  localparam logic [POS_W-1:0] HDR_FIRST = 144;
  localparam logic [POS_W-1:0] TRAIN_START = 288;
  localparam logic [POS_W-1:0] TRAIN_EPOCH_BASE = 264;

  localparam logic [BIN_IDX_W-1:0] PILOT_BIN[NUM_PILOT_SC] = '{6'd43, 6'd57, 6'd7, 6'd21};

  localparam logic signed [DRIFT_W-1:0] HALF_SAMPLE = DRIFT_W'(1) <<< (DRIFT_FRAC - 1);
  localparam logic signed [DRIFT_W-1:0] REVERSE_LIMIT = DRIFT_W'(3) <<< (DRIFT_FRAC - 2);

  // Descriptor as the FD buffer announces it
  typedef struct packed {
    logic [SLOT_W-1:0]        slot;
    logic [TAG_W-1:0]         tag;
    sym_kind_e                kind;
    logic [SYM_W-1:0]         index;
    logic signed [SLIP_W-1:0] slips;
    logic [EXP_W-1:0]         exponent;
  } announce_t;

  typedef struct packed {
    logic [SLOT_W-1:0]        slot;
    logic [TAG_W-1:0]         tag;
    sym_kind_e                kind;
    logic [SYM_W-1:0]         index;
    logic signed [SLIP_W-1:0] slips;
  } job_t;

  typedef struct packed {
    logic [SLOT_W-1:0]        slot;
    sym_kind_e                kind;
    logic [SYM_W-1:0]         index;
    logic signed [SLIP_W-1:0] slips;
  } symbol_t;

  typedef enum logic [1:0] {
    JOB_IDLE,
    JOB_RUN,
    JOB_DRAIN,
    JOB_UPDATE
  } job_state_e;

  /* verilator lint_off UNUSEDSIGNAL */  // the block exponent does not matter to angles
  announce_t announced;
  /* verilator lint_on UNUSEDSIGNAL */
  logic flush_valid;
  logic [TAG_W-1:0] flush_tag;

  assign announced   = announce_t'(slot_done.data[$bits(announce_t)-1:0]);
  assign flush_valid = pkt.flush_valid;
  assign flush_tag   = pkt.flush_tag;

  // Packet parameters and training slips by tag
  logic [2:0] num_ltf[MAX_PACKETS];
  logic short_gi[MAX_PACKETS];
  logic signed [SLIP_W-1:0] train_slips[MAX_PACKETS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < MAX_PACKETS; t++) begin
        num_ltf[t] <= 3'd1;
        short_gi[t] <= 1'b0;
        train_slips[t] <= '0;
      end
    end else begin
      if (pkt.param_valid) begin
        num_ltf[pkt.param_tag]  <= pkt.param.num_ltf;
        short_gi[pkt.param_tag] <= pkt.param.short_gi;
      end
      if (slot_done.valid && announced.kind == SYM_TRAIN) begin
        train_slips[announced.tag] <= announced.slips;
      end
    end
  end

  // Symbol queue
  symbol_t queue_in;
  symbol_t queue_head;
  logic [TAG_W-1:0] queue_head_tag;
  logic queue_push;
  logic queue_pop;
  logic queue_empty;
  /* verilator lint_off UNUSEDSIGNAL */  // eight entries cover every FD buffer slot
  logic queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  job_t head;
  logic head_dead;

  assign queue_push = slot_done.valid && (announced.kind == SYM_HDR || announced.kind == SYM_DATA);
  assign queue_in = '{
          slot: announced.slot,
          kind: announced.kind,
          index: announced.index,
          slips: announced.slips
      };

  dvr_tag_queue #(
      .WIDTH($bits(symbol_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (queue_push),
      .push_tag   (announced.tag),
      .push_data  (queue_in),
      .pop        (queue_pop),
      .flush_valid(flush_valid),
      .flush_tag  (flush_tag),
      .empty      (queue_empty),
      .full       (queue_full),
      .head_tag   (queue_head_tag),
      .head_data  (queue_head),
      .head_dead  (head_dead)
  );

  assign head = '{
          slot: queue_head.slot,
          tag: queue_head_tag,
          kind: queue_head.kind,
          index: queue_head.index,
          slips: queue_head.slips
      };

  // Pilot channels
  logic legacy_valid;
  logic [TAG_W-1:0] legacy_tag;
  logic mimo_valid;
  logic [TAG_W-1:0] mimo_tag;
  logic clear_valid;
  logic [TAG_W-1:0] clear_tag;
  logic [1:0] expected_pilot;
  logic [CHAIN_IDX_W-1:0] expected_chain;
  logic [6:0] symbol_mod;
  logic [SYM_W:0] symbol_number;
  logic signed [EXP_CH_W-1:0] expected_re;
  logic signed [EXP_CH_W-1:0] expected_im;
  job_t job;

  // Pilot channels of a tag are cleared at its T1 only. A flush leaves them,
  // because no job of the flushed tag is left to use them and its next T1
  // clears them. A clear in the flush cycle would also drop a set of another
  // tag that completes in that cycle, or miss a T1 announced in it.
  assign clear_valid = slot_done.valid && announced.kind == SYM_T1;
  assign clear_tag   = announced.tag;

  dvr_track_pilots #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_pilots (
      .clk         (clk),
      .rst_n       (rst_n),
      .pilot_chan  (pilot_chan),
      .clear_valid (clear_valid),
      .clear_tag   (clear_tag),
      .legacy_valid(legacy_valid),
      .legacy_tag  (legacy_tag),
      .mimo_valid  (mimo_valid),
      .mimo_tag    (mimo_tag),
      .use_mimo    (job.kind == SYM_DATA),
      .pilot       (expected_pilot),
      .chain       (expected_chain),
      .symbol_mod  (symbol_mod),
      .symbol_low  (symbol_number[1:0]),
      .expected_re (expected_re),
      .expected_im (expected_im)
  );

  // Job control
  job_state_e state;
  logic [JOB_W-1:0] job_id;
  logic head_ready;
  logic job_flushed;
  logic [2:0] read_count;
  logic [2:0] response_count;
  logic [2:0] predict_step;
  logic [1:0] update_step;
  logic measured;

  logic meas_valid;
  logic [JOB_W-1:0] meas_job;
  logic meas_empty;
  logic signed [PHASE_W-1:0] phase_error;
  logic signed [DRIFT_ERR_W-1:0] drift_error;
  logic [PHASE_W-1:0] phase_predicted;
  logic [PHASE_W-1:0] pilot_turn[NUM_PILOT_SC];

  // A head flushed in this cycle is still marked live, so it waits and is
  // popped dead in the next cycle.
  always_comb begin
    head_ready = 1'b0;
    if (!queue_empty && !head_dead && !(flush_valid && flush_tag == head.tag)) begin
      if (head.kind == SYM_HDR) head_ready = legacy_valid && legacy_tag == head.tag;
      else head_ready = mimo_valid && mimo_tag == head.tag;
    end
  end

  assign queue_pop = !queue_empty && (head_dead || (state == JOB_IDLE && head_ready));
  assign job_flushed = flush_valid && flush_tag == job.tag;
  assign measured = meas_valid && meas_job == job_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= JOB_IDLE;
      job_id <= '0;
      read_count <= '0;
      response_count <= '0;
      predict_step <= '0;
      update_step <= '0;
    end else begin
      if (fd_rd.req_valid && fd_rd.req_ready) read_count <= read_count + 1'b1;
      if (fd_rd.rsp_valid) response_count <= response_count + 1'b1;
      if (predict_step != '0 && predict_step != 3'd7) predict_step <= predict_step + 1'b1;

      case (state)
        JOB_IDLE: begin
          if (queue_pop && !head_dead) begin
            state <= JOB_RUN;
            job_id <= job_id + 1'b1;
            read_count <= '0;
            response_count <= '0;
            predict_step <= 3'd1;
          end
        end
        JOB_RUN: begin
          if (job_flushed) state <= JOB_DRAIN;
          else if (measured) begin
            state <= JOB_UPDATE;
            update_step <= '0;
          end
        end
        JOB_DRAIN: begin
          if (response_count == read_count) state <= JOB_IDLE;
        end
        JOB_UPDATE: begin
          update_step <= update_step + 1'b1;
          if (job_flushed || update_step == 2'd2) state <= JOB_IDLE;
        end
        default: state <= JOB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == JOB_IDLE && queue_pop && !head_dead) job <= head;
  end

  // Pilot reads, the last one releases the slot
  assign fd_rd.req_valid = state == JOB_RUN && read_count < 3'(NUM_PILOT_SC) && !job_flushed;
  assign fd_rd.req_slot = job.slot;
  assign fd_rd.req_bin = PILOT_BIN[read_count[1:0]];
  assign fd_rd.req_release = read_count == 3'(NUM_PILOT_SC - 1);

  // Symbol number n for the pilot values, and n mod 127 from 7-bit digits
  logic [7:0] digit_sum;

  always_comb begin
    symbol_number = (job.kind == SYM_DATA) ? (SYM_W + 1)'(job.index) + (SYM_W + 1)'(HDR_SYMS) :
        (SYM_W + 1)'(job.index);
    digit_sum = 8'(symbol_number[6:0]) + 8'(symbol_number[SYM_W:7]);
    symbol_mod = (digit_sum >= 8'd127) ? 7'(digit_sum - 8'd127) : digit_sum[6:0];
  end

  // Measurement
  logic job_start;
  logic [3:0] meas_mult_users;
  logic signed [MULT_A_W-1:0] meas_mult_a;
  logic signed [MULT_B_W-1:0] meas_mult_b;
  logic signed [MULT_A_W+MULT_B_W-1:0] mult_product;
  logic meas_recip_request;
  logic meas_recip_request_second;
  logic [RECIP_IN_W-1:0] meas_recip_data;
  logic meas_recip_valid;
  logic meas_recip_second;
  logic [15:0] recip_mant;
  logic signed [7:0] recip_exp;
  logic recip_zero;
  logic meas_phase_ready;

  assign job_start = state == JOB_IDLE && queue_pop && !head_dead;

  dvr_track_measure #(
      .NUM_CHAINS (NUM_CHAINS),
      .JOB_W      (JOB_W),
      .DRIFT_ERR_W(DRIFT_ERR_W),
      .MULT_A_W   (MULT_A_W),
      .MULT_B_W   (MULT_B_W),
      .RECIP_IN_W (RECIP_IN_W)
  ) u_measure (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (job_start),
      .job                 (job_id),
      .in_valid            (fd_rd.rsp_valid),
      .in_pilot            (response_count[1:0]),
      .in_bins             (fd_rd.rsp_data),
      .expected_pilot      (expected_pilot),
      .expected_chain      (expected_chain),
      .expected_re         (expected_re),
      .expected_im         (expected_im),
      .predicted_phase     (phase_predicted),
      .predicted_turn      (pilot_turn),
      .mult_users          (meas_mult_users),
      .mult_a              (meas_mult_a),
      .mult_b              (meas_mult_b),
      .mult_product        (mult_product),
      .recip_request       (meas_recip_request),
      .recip_request_second(meas_recip_request_second),
      .recip_data          (meas_recip_data),
      .recip_valid         (meas_recip_valid),
      .recip_second        (meas_recip_second),
      .recip_mant          (recip_mant),
      .recip_exp           (recip_exp),
      .recip_zero          (recip_zero),
      .phase_ready         (meas_phase_ready),
      .out_valid           (meas_valid),
      .out_job             (meas_job),
      .out_empty           (meas_empty),
      .out_phase_error     (phase_error),
      .out_drift_error     (drift_error)
  );

  // Loop state
  logic loop_valid;
  logic [TAG_W-1:0] loop_tag;
  logic loop_mimo;
  logic [PHASE_W-1:0] phase;
  logic signed [LOOP_FREQ_W-1:0] freq;
  logic signed [DRIFT_W-1:0] drift;
  logic signed [RATE_W-1:0] rate;
  logic signed [DRIFT_W-1:0] epoch_drift;
  logic signed [SLIP_W-1:0] requested;
  logic [POS_W-1:0] origin;
  logic nco_enable;

  logic new_packet;
  logic loop_start;
  logic switching;

  assign new_packet = !loop_valid || loop_tag != head.tag || (head.kind == SYM_HDR && head.index == '0);
  assign loop_start = job_start && new_packet;

  // Header symbol 0 still runs at the coarse frequency, 112 samples after the
  // middle of T1 and T2, while the NCO's phase jump with the fine correction
  // keeps every later symbol at the legacy estimate's phase. Its phase is
  // therefore predicted as 112 x the fine correction, which stays out of the
  // loop's phase.
  localparam int TURN_FRAC = FREQ_W - PHASE_W;

  logic signed [FREQ_W+7:0] fine_sweep;
  logic [PHASE_W-1:0] header_turn;

  assign fine_sweep = ((FREQ_W + 8)'(acq_fine) <<< 7) - ((FREQ_W + 8)'(acq_fine) <<< 4);

  always_ff @(posedge clk) begin
    if (predict_step == 3'd2) begin
      header_turn <= (job.kind == SYM_HDR && job.index == '0) ?
          PHASE_W'((fine_sweep + (FREQ_W + 8)'(1 <<< (TURN_FRAC - 1))) >>> TURN_FRAC) : '0;
    end
  end

  // Prediction, one step per cycle after the job starts
  logic [POS_W-1:0] position;
  logic [POS_W-1:0] epoch_position;
  logic [POS_W-1:0] step;
  logic signed [RATE_W+STEP_W:0] rate_step;
  logic signed [RATE_W+STEP_W:0] rate_epoch;
  logic signed [DRIFT_W-1:0] drift_predicted;
  logic signed [DRIFT_W-1:0] epoch_predicted;
  logic signed [DRIFT_W-1:0] residual_predicted;

  function automatic logic [STEP_W-1:0] clamp_step(input logic [POS_W-1:0] value);
    return (value >= POS_W'(1 << STEP_W)) ? '1 : STEP_W'(value);
  endfunction

  function automatic logic signed [DRIFT_W-1:0] slip_offset(input logic signed [SLIP_W-1:0] slips);
    return DRIFT_W'(slips) <<< DRIFT_FRAC;
  endfunction

  always_ff @(posedge clk) begin
    logic [2:0] ltf;
    logic [POS_W-1:0] gi;
    logic [POS_W-1:0] index;
    logic signed [DRIFT_W+5:0] scaled;
    ltf = num_ltf[job.tag];
    gi = short_gi[job.tag] ? POS_W'(GI_SHORT) : POS_W'(GI_LONG);
    index = POS_W'(job.index);
    case (predict_step)
      3'd1: begin
        if (job.kind == SYM_HDR) begin
          position <= HDR_FIRST + (index << 6) + (index << 4);
        end else begin
          position <= TRAIN_START + (POS_W'(ltf) << 6) + (POS_W'(ltf) << 4) + gi + (index << 6) +
              (short_gi[job.tag] ? index << 3 : index << 4);
        end
        epoch_position <= TRAIN_EPOCH_BASE + (POS_W'(ltf) << 5) + (POS_W'(ltf) << 3);
      end
      3'd2: begin
        step <= position - (switching ? epoch_position : origin);
        rate_step <= (RATE_W + STEP_W + 1)'(mult_product);
      end
      3'd3: begin
        rate_epoch <= (RATE_W + STEP_W + 1)'(mult_product);
        drift_predicted <= drift + DRIFT_W'(rate_step >>> (RATE_FRAC - DRIFT_FRAC));
        phase_predicted <= switching ? '0 : phase + header_turn;
      end
      3'd4: begin
        epoch_predicted <= switching ?
            drift + DRIFT_W'(rate_epoch >>> (RATE_FRAC - DRIFT_FRAC)) + slip_offset(
            train_slips[job.tag]) : epoch_drift;
      end
      3'd5: begin
        residual_predicted <= drift_predicted + slip_offset(job.slips) - epoch_predicted;
      end
      3'd6: begin
        // k x residual x 2^16 / 64 angle units, with k = 21 = 16 + 4 + 1 and 7 = 8 - 1
        scaled = ((DRIFT_W + 6)'(residual_predicted) <<< 4) + ((DRIFT_W + 6)'(residual_predicted) <<< 2) +
            (DRIFT_W + 6)'(residual_predicted);
        pilot_turn[3] <= PHASE_W'((scaled + (DRIFT_W + 6)'(512)) >>> 10);
        pilot_turn[0] <= PHASE_W'((-scaled + (DRIFT_W + 6)'(512)) >>> 10);
        scaled = ((DRIFT_W + 6)'(residual_predicted) <<< 3) - (DRIFT_W + 6)'(residual_predicted);
        pilot_turn[2] <= PHASE_W'((scaled + (DRIFT_W + 6)'(512)) >>> 10);
        pilot_turn[1] <= PHASE_W'((-scaled + (DRIFT_W + 6)'(512)) >>> 10);
      end
      default: ;
    endcase
  end

  // 1 / step for both loop gains. On the switch to the MIMO estimate the
  // errors are measured against that estimate, so the step runs from its epoch.
  // The step shares the reciprocal with the measurement, whose requests come
  // long after prediction step 3 of the same job.
  localparam logic [1:0] RECIP_SUM_W = 2'd0;
  localparam logic [1:0] RECIP_SUM_WK2 = 2'd1;
  localparam logic [1:0] RECIP_STEP = 2'd2;

  logic recip_in_valid;
  logic [RECIP_IN_W-1:0] recip_in_data;
  logic [1:0] recip_in_use;
  logic recip_out_valid;
  logic [JOB_W+1:0] recip_out_user;
  logic [JOB_W-1:0] recip_out_job;
  logic [1:0] recip_out_use;
  logic step_valid;
  logic [15:0] gain_mant;
  logic signed [7:0] gain_exp;

  assign recip_in_valid = meas_recip_request || predict_step == 3'd3;
  assign recip_in_data = meas_recip_request ? meas_recip_data : RECIP_IN_W'(step);
  assign recip_in_use = !meas_recip_request ? RECIP_STEP :
      meas_recip_request_second ? RECIP_SUM_WK2 : RECIP_SUM_W;

  dvr_recip #(
      .IN_W  (RECIP_IN_W),
      .USER_W(JOB_W + 2)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_in_valid),
      .in_data  (recip_in_data),
      .in_user  ({job_id, recip_in_use}),
      .out_valid(recip_out_valid),
      .out_mant (recip_mant),
      .out_exp  (recip_exp),
      .out_zero (recip_zero),
      .out_user (recip_out_user)
  );

  assign {recip_out_job, recip_out_use} = recip_out_user;
  assign step_valid = recip_out_valid && recip_out_use == RECIP_STEP;
  assign meas_recip_valid = recip_out_valid && recip_out_use != RECIP_STEP &&
      recip_out_job == job_id;
  assign meas_recip_second = recip_out_use == RECIP_SUM_WK2;

  always_ff @(posedge clk) begin
    if (step_valid) begin
      gain_mant <= recip_mant;
      gain_exp  <= recip_exp;
    end
  end

  // Update
  logic [PHASE_W-1:0] phase_new;
  logic signed [DRIFT_W-1:0] drift_new;
  logic signed [PHASE_W+16:0] freq_product;
  logic signed [DRIFT_ERR_W+16:0] rate_product;
  logic signed [PHASE_W-1:0] phase_error_used;
  logic signed [DRIFT_ERR_W-1:0] drift_error_used;

  assign phase_error_used = meas_empty ? '0 : phase_error;
  assign drift_error_used = meas_empty ? '0 : drift_error;

  // Shared multiplier. Prediction steps 2 and 3 come first in a job, the
  // measurement follows, and the two gain products fill cycles that the
  // measurement leaves free.
  logic [3:0] loop_mult_users;
  logic signed [MULT_A_W-1:0] mult_a;
  logic signed [MULT_B_W-1:0] mult_b;

  assign loop_mult_users = {
    predict_step == 3'd2,
    predict_step == 3'd3,
    state == JOB_RUN && meas_phase_ready,
    state == JOB_RUN && measured
  };

  always_comb begin
    mult_a = meas_mult_a;
    mult_b = meas_mult_b;
    if (meas_mult_users != '0) begin
      mult_a = meas_mult_a;
      mult_b = meas_mult_b;
    end else if (loop_mult_users[3]) begin
      mult_a = MULT_A_W'(rate);
      mult_b = MULT_B_W'($signed({1'b0, clamp_step(position - origin)}));
    end else if (loop_mult_users[2]) begin
      mult_a = MULT_A_W'(rate);
      mult_b = MULT_B_W'($signed({1'b0, clamp_step(epoch_position - origin)}));
    end else if (loop_mult_users[1]) begin
      mult_a = MULT_A_W'(phase_error_used);
      mult_b = MULT_B_W'($signed({1'b0, gain_mant}));
    end else if (loop_mult_users[0]) begin
      mult_a = MULT_A_W'(drift_error_used);
      mult_b = MULT_B_W'($signed({1'b0, gain_mant}));
    end
  end

  assign mult_product = mult_a * mult_b;

  // Rounded arithmetic shift, right for a positive amount
  function automatic logic signed [LOOP_FREQ_W-1:0] freq_increment(
      input logic signed [PHASE_W+16:0] product, input logic signed [7:0] exponent);
    // error x 2^24 / (8 step) in 2^-40 turns per sample is product x 2^(6 + exponent)
    int right;
    logic signed [LOOP_FREQ_W-1:0] wide;
    right = -(6 + int'(exponent));
    wide  = LOOP_FREQ_W'(product);
    if (right <= 0) return wide;
    return (wide + (LOOP_FREQ_W'(1) <<< (right - 1))) >>> right;
  endfunction

  function automatic logic signed [RATE_W-1:0] rate_increment(
      input logic signed [DRIFT_ERR_W+16:0] product, input logic signed [7:0] exponent);
    // error x 2^16 / (32 step) in 2^-36 samples per sample is product x 2^(exponent - 4)
    int right;
    logic signed [DRIFT_ERR_W+16:0] rounded;
    right   = 4 - int'(exponent);
    rounded = (product + ((DRIFT_ERR_W + 17)'(1) <<< (right - 1))) >>> right;
    if (rounded > (DRIFT_ERR_W + 17)'((1 <<< (RATE_W - 1)) - 1))
      return {1'b0, {(RATE_W - 1) {1'b1}}};
    if (rounded < -(DRIFT_ERR_W + 17)'(1 <<< (RATE_W - 1))) return {1'b1, {(RATE_W - 1) {1'b0}}};
    return RATE_W'(rounded);
  endfunction

  function automatic logic signed [PHASE_W-1:0] ramp_of(input logic signed [DRIFT_W-1:0] residual);
    logic signed [DRIFT_W-1:0] rounded;
    rounded = (residual + DRIFT_W'(512)) >>> 10;
    if (rounded > DRIFT_W'(32767)) return 16'sd32767;
    if (rounded < -DRIFT_W'(32768)) return -16'sd32768;
    return PHASE_W'(rounded);
  endfunction

  always_ff @(posedge clk) begin
    if (loop_mult_users[1]) freq_product <= (PHASE_W + 17)'(mult_product);
    if (state == JOB_RUN && measured) begin
      phase_new <= phase_predicted + phase_error_used;
      drift_new <= drift_predicted + DRIFT_W'(drift_error_used);
      rate_product <= (DRIFT_ERR_W + 17)'(mult_product);
    end
  end

  // Loop registers
  logic update_commit;
  logic update_finish;
  logic signed [DRIFT_W-1:0] drift_check;
  logic last_insert;
  logic last_drop;
  logic slip_insert;
  logic slip_drop;

  assign update_commit = state == JOB_UPDATE && update_step == 2'd0 && !job_flushed;
  assign update_finish = state == JOB_UPDATE && update_step == 2'd1 && !job_flushed;
  assign drift_check = drift + slip_offset(requested);

  // A slip against the direction of the last one needs three quarters of a
  // sample, so measurement noise right after a slip cannot undo it.
  assign slip_insert = requested == job.slips &&
      drift_check > (last_drop ? REVERSE_LIMIT : HALF_SAMPLE);
  assign slip_drop = requested == job.slips &&
      drift_check < -(last_insert ? REVERSE_LIMIT : HALF_SAMPLE);
  assign switching = job.kind == SYM_DATA && !loop_mimo;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_valid <= 1'b0;
      loop_tag <= '0;
      loop_mimo <= 1'b0;
      phase <= '0;
      freq <= '0;
      drift <= '0;
      rate <= '0;
      epoch_drift <= '0;
      requested <= '0;
      last_insert <= 1'b0;
      last_drop <= 1'b0;
      origin <= LEGACY_EPOCH;
      nco_enable <= 1'b0;
    end else begin
      if (loop_start) begin
        loop_valid <= 1'b1;
        loop_tag <= head.tag;
        loop_mimo <= 1'b0;
        phase <= '0;
        freq <= '0;
        drift <= '0;
        rate <= '0;
        epoch_drift <= '0;
        requested <= '0;
        last_insert <= 1'b0;
        last_drop <= 1'b0;
        origin <= LEGACY_EPOCH;
        nco_enable <= 1'b1;
      end

      if (update_commit) begin
        phase <= phase_new - header_turn;
        drift <= drift_new;
        freq <= freq + freq_increment(freq_product, gain_exp);
        rate <= rate + rate_increment(rate_product, gain_exp);
        epoch_drift <= epoch_predicted;
        origin <= position;
        if (job.kind == SYM_DATA) loop_mimo <= 1'b1;
      end

      if (update_finish && slip_insert) begin
        requested   <= requested - 1'b1;
        last_insert <= 1'b1;
        last_drop   <= 1'b0;
      end else if (update_finish && slip_drop) begin
        requested   <= requested + 1'b1;
        last_insert <= 1'b0;
        last_drop   <= 1'b1;
      end

      // A flush of the loop's old tag must not undo a new packet's start in the
      // same cycle. The flushed tag's own head is never started in its flush cycle.
      if (nco_clear) nco_enable <= 1'b0;
      if (flush_valid && loop_tag == flush_tag && !loop_start) begin
        loop_valid <= 1'b0;
        nco_enable <= 1'b0;
      end
    end
  end

  // Outputs to the detector, one cycle after the update
  always_ff @(posedge clk) begin
    if (!rst_n) corr_valid <= 1'b0;
    else corr_valid <= update_commit;
  end

  always_ff @(posedge clk) begin
    if (update_commit) begin
      corr_tag   <= job.tag;
      corr_kind  <= job.kind;
      corr_index <= job.index;
      corr_phase <= phase_new;
      corr_ramp  <= ramp_of(drift_new + slip_offset(job.slips) - epoch_predicted);
    end
  end

  // Slip request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slip_request.valid <= 1'b0;
    end else begin
      slip_request.valid <= update_finish && (slip_insert || slip_drop);
    end
  end

  always_ff @(posedge clk) begin
    if (update_finish) begin
      slip_request.tag <= job.tag;
      slip_request.data <= '0;
      slip_request.data[0] <= slip_insert;
    end
  end

  // NCO and record figures
  function automatic logic signed [FREQ_W-1:0] freq_out(input logic signed [LOOP_FREQ_W-1:0] value);
    logic signed [LOOP_FREQ_W:0] rounded;
    rounded = ((LOOP_FREQ_W + 1)'(value) + (LOOP_FREQ_W + 1)'(1 <<< (FREQ_EXTRA - 1))) >>> FREQ_EXTRA;
    if (rounded > (LOOP_FREQ_W + 1)'((1 <<< (FREQ_W - 1)) - 1))
      return {1'b0, {(FREQ_W - 1) {1'b1}}};
    if (rounded < -(LOOP_FREQ_W + 1)'(1 <<< (FREQ_W - 1))) return {1'b1, {(FREQ_W - 1) {1'b0}}};
    return FREQ_W'(rounded);
  endfunction

  function automatic logic signed [15:0] sco_out(input logic signed [RATE_W-1:0] value);
    logic signed [RATE_W-1:0] rounded;
    rounded = (value + RATE_W'(1 <<< (RATE_FRAC - 24 - 1))) >>> (RATE_FRAC - 24);
    if (rounded > RATE_W'(32767)) return 16'sd32767;
    if (rounded < -RATE_W'(32768)) return -16'sd32768;
    return 16'(rounded);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nco_correction <= '0;
      figure_valid   <= 1'b0;
    end else begin
      nco_correction <= nco_enable ? freq_out(freq) : '0;
      figure_valid   <= update_finish && !figure_hold;
    end
  end

  // While the power may be vanishing the record keeps the figures from before,
  // because the symbols tracked meanwhile can be noise
  always_ff @(posedge clk) begin
    if (update_finish && !figure_hold) begin
      figure_tag   <= job.tag;
      figure_cfo   <= freq_out(freq);
      figure_sco   <= sco_out(rate);
      figure_slips <= (job.slips == -SLIP_W'(128)) ? SLIP_W'(127) : -job.slips;
    end
  end

endmodule
