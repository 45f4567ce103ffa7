// Channel estimator. For each packet we first sum the T1 - T2 and T1 + T2
// powers and the T2 x conj(T1) cross term over the used bins to get the noise
// variance and SNR with the T1 to T2 phase taken out, then stream
// the legacy estimate (T1 + T2) / 2 times L as a one-stream channel for the
// header. Once the header parameters and every stream-training slot are in,
// we remove the cover with additions only, smooth across subcarriers when the
// SNR is low, and stream one channel matrix per subcarrier, pilots first and
// data at one per 2 x N_ss cycles.
module dvr_chest
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS  = MAX_CHAINS,
    parameter int NUM_STREAMS = MAX_STREAMS
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                       [ NUM_CHAINS-1:0]                 chain_mask,
    input  logic                       [            7:0]                 smooth_snr,
           dvr_event_if.dst                                              fd_done,
           dvr_pkt_if.unit                                               pkt,
           dvr_fdrd_if.priority_reader                                   fd,
           dvr_chmat_if.src                                              chmat,
    output logic                                                         pilot_valid,
    output logic                       [            1:0]                 pilot_index,
    output logic                       [      TAG_W-1:0]                 pilot_tag,
    output logic                                                         pilot_legacy,
    output logic                       [   STREAM_W-1:0]                 pilot_nss_m1,
    output chan_t                      [NUM_STREAMS-1:0][NUM_CHAINS-1:0] pilot_data,
    output logic                                                         snr_valid,
    output logic                       [      TAG_W-1:0]                 snr_tag,
    output logic signed                [           11:0]                 snr_db,
    output logic                       [            1:0]                 smooth_kernel
);

  localparam int SLOT_W = 3;
  localparam int TAGS = 1 << TAG_W;
  localparam int POSITIONS = NUM_USED_SC;
  localparam int POS_W = $clog2(POSITIONS);
  // Training slots of the largest packet of the build, and slots read per
  // position, which include T1 and T2
  localparam int TRAIN_MAX = NUM_STREAMS > 2 ? 4 : NUM_STREAMS;
  localparam int TRAIN_W = TRAIN_MAX > 1 ? $clog2(TRAIN_MAX) : 1;
  localparam int PASS_SLOTS = TRAIN_MAX > 2 ? TRAIN_MAX : 2;
  localparam int PASS_W = $clog2(PASS_SLOTS);
  localparam int ACC_W = BIN_W + 1 + PASS_W;
  localparam int SUM_W = 42;
  localparam int LOG_W = $clog2(SUM_W) + 6;
  // A smoothed one-stream beat returns its queue place eight cycles after its
  // last read, so five places keep one beat per two cycles going with one to
  // spare
  localparam int OUT_DEPTH = 5;
  localparam int CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int PACE_W = $clog2(2 * NUM_STREAMS);
  localparam int NOISE_STEP_W = 5;

  localparam logic [1:0] KERNEL_NONE = 2'd0;
  localparam logic [1:0] KERNEL_THREE = 2'd1;
  localparam logic [1:0] KERNEL_FIVE = 2'd2;

  // Bin of each output position: pilots k = -21, -7, 7, 21, then data k = -26 to 26
  localparam logic [BIN_IDX_W-1:0] POS_BIN[POSITIONS] = '{
      6'd43,
      6'd57,
      6'd7,
      6'd21,
      6'd38,
      6'd39,
      6'd40,
      6'd41,
      6'd42,
      6'd44,
      6'd45,
      6'd46,
      6'd47,
      6'd48,
      6'd49,
      6'd50,
      6'd51,
      6'd52,
      6'd53,
      6'd54,
      6'd55,
      6'd56,
      6'd58,
      6'd59,
      6'd60,
      6'd61,
      6'd62,
      6'd63,
      6'd1,
      6'd2,
      6'd3,
      6'd4,
      6'd5,
      6'd6,
      6'd8,
      6'd9,
      6'd10,
      6'd11,
      6'd12,
      6'd13,
      6'd14,
      6'd15,
      6'd16,
      6'd17,
      6'd18,
      6'd19,
      6'd20,
      6'd22,
      6'd23,
      6'd24,
      6'd25,
      6'd26
  };

  // Bins where the long training sends -1
  localparam logic [FFT_SIZE-1:0] LTF_NEGATIVE = 64'h3ac4d2c0077cff02;

  // Cover rows, bit n set where P[s][n] = -1
  localparam logic [3:0] COVER_NEGATIVE[MAX_STREAMS] = '{4'b0000, 4'b1010, 4'b1100, 4'b0110};

  typedef chan_t [NUM_STREAMS-1:0][NUM_CHAINS-1:0] matrix_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SUM,
    ST_SUM_WAIT,
    ST_ALIGN,
    ST_ALIGNED,
    ST_NOISE,
    ST_LEGACY,
    ST_LEGACY_DRAIN,
    ST_TRAIN_WAIT,
    ST_MIMO_START,
    ST_MIMO,
    ST_MIMO_DRAIN,
    ST_SMOOTH
  } state_e;

  state_e state;
  logic [TAG_W-1:0] current;

  // Slot records per tag, filled from completions
  logic [TAGS-1:0] have_t1;
  logic [TAGS-1:0] have_t2;
  logic [TAGS-1:0] have_param;
  logic [SLOT_W-1:0] t1_slot[TAGS];
  logic [SLOT_W-1:0] t2_slot[TAGS];
  logic [EXP_W-1:0] t1_exponent[TAGS];
  logic [EXP_W-1:0] train_exponent[TAGS];
  logic [TRAIN_MAX-1:0] train_have[TAGS];
  logic [SLOT_W-1:0] train_slot[TAGS][TRAIN_MAX];
  logic [STREAM_W-1:0] nss_of[TAGS];
  logic [TAGS-1:0] beamformed_of;

  logic [SLOT_W-1:0] done_slot;
  sym_kind_e done_kind;
  logic [TRAIN_W-1:0] done_index;
  logic [EXP_W-1:0] done_exponent;
  logic finish;

  assign done_exponent = fd_done.data[EXP_W-1:0];
  assign done_index = fd_done.data[SLIP_W+EXP_W+:TRAIN_W];
  assign done_kind = sym_kind_e'(fd_done.data[SYM_W+SLIP_W+EXP_W+:3]);
  assign done_slot = fd_done.data[TAG_W+3+SYM_W+SLIP_W+EXP_W+:SLOT_W];

  always_ff @(posedge clk) begin
    for (int t = 0; t < TAGS; t++) begin
      if (!rst_n) begin
        have_t1[t] <= 1'b0;
        have_t2[t] <= 1'b0;
        have_param[t] <= 1'b0;
        train_have[t] <= '0;
      end else begin
        if (fd_done.valid && fd_done.tag == TAG_W'(t)) begin
          case (done_kind)
            SYM_T1: have_t1[t] <= 1'b1;
            SYM_T2: have_t2[t] <= 1'b1;
            SYM_TRAIN: train_have[t][done_index] <= 1'b1;
            default: ;
          endcase
        end
        if (pkt.param_valid && pkt.param_tag == TAG_W'(t)) have_param[t] <= 1'b1;
        if ((pkt.flush_valid && pkt.flush_tag == TAG_W'(t)) || (finish && current == TAG_W'(t)))
        begin
          have_t1[t] <= 1'b0;
          have_t2[t] <= 1'b0;
          have_param[t] <= 1'b0;
          train_have[t] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < TAGS; t++) begin
      if (fd_done.valid && fd_done.tag == TAG_W'(t)) begin
        case (done_kind)
          SYM_T1: begin
            t1_slot[t] <= done_slot;
            t1_exponent[t] <= done_exponent;
          end
          SYM_T2:  t2_slot[t] <= done_slot;
          SYM_TRAIN: begin
            train_slot[t][done_index] <= done_slot;
            train_exponent[t] <= done_exponent;
          end
          default: ;
        endcase
      end
      if (pkt.param_valid && pkt.param_tag == TAG_W'(t)) begin
        nss_of[t] <= pkt.param.nss_m1;
        beamformed_of[t] <= pkt.param.beamformed;
      end
    end
  end

  // Packet order from T1 completions, flushed tags drop out
  logic [TAGS-1:0] order_valid;
  logic [TAG_W-1:0] order_tag[TAGS];
  logic [TAG_W:0] order_count;
  logic order_push;
  logic order_pop;
  logic start_flushed;

  assign order_push = fd_done.valid && done_kind == SYM_T1 &&
      !(pkt.flush_valid && pkt.flush_tag == fd_done.tag);
  assign start_flushed = pkt.flush_valid && pkt.flush_tag == order_tag[0];
  assign order_pop  = order_count != '0 && (!order_valid[0] || finish);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_count <= '0;
      order_valid <= '0;
    end else begin
      logic [TAGS-1:0] valid_next;
      logic [TAG_W-1:0] tag_next[TAGS];
      logic [TAG_W:0] count_next;
      valid_next = order_valid;
      tag_next   = order_tag;
      count_next = order_count;
      for (int i = 0; i < TAGS; i++) begin
        if (pkt.flush_valid && order_tag[i] == pkt.flush_tag) valid_next[i] = 1'b0;
      end
      if (order_pop) begin
        for (int i = 0; i < TAGS - 1; i++) begin
          valid_next[i] = valid_next[i+1];
          tag_next[i]   = tag_next[i+1];
        end
        valid_next[TAGS-1] = 1'b0;
        count_next = count_next - 1'b1;
      end
      if (order_push && count_next < (TAG_W + 1)'(TAGS)) begin
        valid_next[count_next[TAG_W-1:0]] = 1'b1;
        tag_next[count_next[TAG_W-1:0]] = fd_done.tag;
        count_next = count_next + 1'b1;
      end
      order_valid <= valid_next;
      order_tag   <= tag_next;
      order_count <= count_next;
    end
  end

  // Pass settings
  logic sum_pass;
  logic [2:0] reads_per_pos;
  logic [1:0] ltf_shift;
  logic [STREAM_W-1:0] out_nss;
  logic out_beamformed;
  logic out_legacy;
  noise_t out_noise;
  logic [SLOT_W-1:0] pass_slot[PASS_SLOTS];
  logic smooth_on;
  logic five_taps;
  logic smooth_valid;
  logic [POS_W-1:0] smooth_beat;
  matrix_t smooth_data;
  logic acc_ready;
  logic abort;

  assign abort = pkt.flush_valid && pkt.flush_tag == current && state != ST_IDLE;

  // Read order of the smoothing pass
  logic smoothing;
  logic [POS_W-1:0] walk_place;
  logic [BIN_IDX_W-1:0] walk_bin;
  logic walk_present;
  logic walk_produce;
  logic walk_restart;
  logic [POS_W-1:0] walk_beat;
  logic walk_final;

  assign smoothing = state == ST_SMOOTH;

  // Read issue. A step that makes a beat waits at its last read for a place
  // in the output queue. Steps past the last subcarrier read nothing. A
  // smoothing step's last read is raised once its rotator plan fits. It asks
  // the FD buffer for priority when the plan would not fit a cycle later,
  // because a later grant would land it on rotator cycles already taken.
  logic [POS_W-1:0] issue_pos;
  logic [1:0] issue_read;
  logic issue_virtual;
  logic issue_produce;
  logic issuing;
  logic issue_fire;
  logic issue_last_read;
  logic issue_done;
  logic [CREDIT_W-1:0] credits;
  logic out_fire;
  logic plan_ready;
  logic plan_can_wait;
  logic plan_fire;

  assign issue_virtual = smoothing && !walk_present;
  assign issue_produce = smoothing ? walk_produce : !sum_pass;
  assign issue_last_read = issue_virtual || issue_read == 2'(reads_per_pos - 1'b1);
  assign issuing = state == ST_SUM || ((state == ST_LEGACY || state == ST_MIMO || smoothing) &&
                                       !(issue_last_read && issue_produce && credits == '0) &&
                                       !(smoothing && issue_last_read && !plan_ready));
  assign issue_done = issue_fire && issue_last_read &&
      (smoothing ? walk_final : issue_pos == POS_W'(POSITIONS - 1));

  assign fd.req_valid = issuing && !issue_virtual;
  assign fd.req_slot = pass_slot[PASS_W'(issue_read)];
  assign fd.req_bin = smoothing ? walk_bin : POS_BIN[issue_pos];
  assign fd.req_release = !sum_pass &&
      (smoothing ? walk_place : issue_pos) == POS_W'(POSITIONS - 1);
  assign fd.req_priority = fd.req_valid && smoothing && issue_last_read && !plan_can_wait;
  assign issue_fire = issuing && (issue_virtual || fd.req_ready);
  assign plan_fire = smoothing && issue_fire && issue_last_read;

  dvr_chest_order u_order (
      .clk(clk),
      .rst_n(rst_n),
      .load(!smoothing),
      .five_taps(five_taps),
      .advance(smoothing && issue_fire && issue_last_read),
      .place(walk_place),
      .bin(walk_bin),
      .present(walk_present),
      .produce(walk_produce),
      .restart(walk_restart),
      .beat(walk_beat),
      .final_step(walk_final)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || !(state == ST_SUM || state == ST_LEGACY || state == ST_MIMO || smoothing)) begin
      issue_pos  <= '0;
      issue_read <= '0;
    end else if (issue_fire) begin
      if (issue_last_read) begin
        issue_read <= '0;
        issue_pos  <= issue_pos + 1'b1;
      end else begin
        issue_read <= issue_read + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state == ST_IDLE || abort) credits <= CREDIT_W'(OUT_DEPTH);
    else begin
      case ({
        issue_fire && issue_last_read && issue_produce, out_fire
      })
        2'b10:   credits <= credits - 1'b1;
        2'b01:   credits <= credits + 1'b1;
        default: ;
      endcase
    end
  end

  // Read context, aligned with the buffer's two-cycle response
  typedef struct packed {
    logic                 valid;
    logic                 fetch;
    logic                 sum;
    logic [1:0]           read;
    logic                 last;
    logic [BIN_IDX_W-1:0] bin;
    logic [POS_W-1:0]     pos;
    logic                 smooth;
    logic                 produce;
    logic                 restart;
    logic [POS_W-1:0]     place;
  } context_t;

  context_t context_pipe[2];

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      context_pipe[0].valid <= 1'b0;
      context_pipe[1].valid <= 1'b0;
    end else begin
      context_pipe[0] <= '{
          valid: issue_fire,
          fetch: !issue_virtual,
          sum: sum_pass,
          read: issue_read,
          last: issue_last_read,
          bin: fd.req_bin,
          pos: smoothing ? walk_beat : issue_pos,
          smooth: smoothing,
          produce: issue_produce,
          restart: walk_restart,
          place: walk_place
      };
      context_pipe[1] <= context_pipe[0];
    end
  end

  context_t response;
  bin_t [NUM_CHAINS-1:0] response_data;

  assign response = context_pipe[1];

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) response_data[c] = chain_mask[c] ? fd.rsp_data[c] : '0;
  end

  // Multipliers shared by the power sums and the smoothing rotators, with a
  // registered product
  localparam int LANE_A_W = CH_W + 3;
  localparam int LANE_B_W = BIN_W + 1;

  logic signed [BIN_W:0] power_a[NUM_CHAINS][3];
  logic signed [BIN_W:0] power_b[NUM_CHAINS][3];
  logic signed [2*BIN_W+1:0] power_product[NUM_CHAINS][3];
  logic rotate_use;
  logic signed [LANE_A_W-1:0] rotate_a[NUM_CHAINS][3];
  logic signed [LANE_B_W-1:0] rotate_b[NUM_CHAINS][3];
  logic signed [LANE_A_W+LANE_B_W-1:0] lane_product[NUM_CHAINS][3];
  logic signed [LANE_A_W-1:0] lane_power_a[NUM_CHAINS][3];
  logic signed [LANE_B_W-1:0] lane_power_b[NUM_CHAINS][3];

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      for (int lane = 0; lane < 3; lane++) begin
        lane_power_a[c][lane] = LANE_A_W'(power_a[c][lane]);
        lane_power_b[c][lane] = LANE_B_W'(power_b[c][lane]);
        power_product[c][lane] = (2 * BIN_W + 2)'(lane_product[c][lane]);
      end
    end
  end

  dvr_chest_lanes #(
      .NUM_CHAINS(NUM_CHAINS),
      .LANES(3),
      .A_W(LANE_A_W),
      .B_W(LANE_B_W)
  ) u_lanes (
      .clk(clk),
      .select_smooth(rotate_use),
      .power_a(lane_power_a),
      .power_b(lane_power_b),
      .smooth_a(rotate_a),
      .smooth_b(rotate_b),
      .product(lane_product)
  );

  // Training power, noise variance and SNR logarithms
  logic power_pending;
  logic power_busy;
  logic align_start;
  logic align_valid;
  logic noise_start;
  logic noise_valid;
  noise_t noise_value;
  logic signed [NOISE_STEP_W-1:0] noise_step;
  logic [2:0] enabled_chains;
  logic [LOG_W-1:0] signal_log;
  logic [LOG_W-1:0] noise_log;

  always_comb begin
    enabled_chains = '0;
    for (int c = 0; c < NUM_CHAINS; c++) enabled_chains = enabled_chains + 3'(chain_mask[c]);
  end

  assign power_busy = context_pipe[0].valid || context_pipe[1].valid || power_pending;
  assign align_start = state == ST_SUM_WAIT && !power_busy;
  assign noise_start = state == ST_ALIGNED ||
      (state == ST_TRAIN_WAIT && have_param[current] &&
       (train_have[current] & ltf_mask(
      nss_of[current]
  )) == ltf_mask(
      nss_of[current]
  ));
  assign noise_step = state == ST_ALIGNED ? '0 :
      NOISE_STEP_W'(train_exponent[current]) - NOISE_STEP_W'(t1_exponent[current]);

  function automatic logic [TRAIN_MAX-1:0] ltf_mask(input logic [STREAM_W-1:0] nss_m1);
    case (nss_m1)
      2'd0: return TRAIN_MAX'(4'b0001);
      2'd1: return TRAIN_MAX'(4'b0011);
      default: return TRAIN_MAX'(4'b1111);
    endcase
  endfunction

  dvr_chest_power #(
      .NUM_CHAINS(NUM_CHAINS),
      .SUM_W(SUM_W),
      .LOG_W(LOG_W),
      .NOISE_STEP_W(NOISE_STEP_W)
  ) u_power (
      .clk(clk),
      .rst_n(rst_n),
      .cancel(abort),
      .clear(state == ST_IDLE),
      .first_valid(response.valid && response.sum && response.read == '0),
      .second_valid(response.valid && response.sum && response.read == 2'd1),
      .in_data(response_data),
      .align_start(align_start),
      .align_load(state == ST_ALIGN),
      .noise_start(noise_start),
      .noise_step(noise_step),
      .enabled_chains(enabled_chains),
      .sums_pending(power_pending),
      .align_valid(align_valid),
      .noise_valid(noise_valid),
      .noise_value(noise_value),
      .signal_log(signal_log),
      .noise_log(noise_log),
      .lane_a(power_a),
      .lane_b(power_b),
      .lane_product(power_product)
  );

  // SNR in 1/32 of a factor 2: log2(S) - log2(D) - 1, since SNR = S / 2D
  logic signed [ LOG_W+1:0] snr_log;
  logic signed [ LOG_W+1:0] threshold_off;
  logic signed [ LOG_W+1:0] threshold_three;
  logic signed [LOG_W+12:0] snr_scaled;

  // 680 / 64 approximates 32 / (10 log10 2), and 680 = 512 + 128 + 32 + 8
  function automatic logic signed [LOG_W+1:0] db_to_log(input logic signed [9:0] db);
    logic signed [LOG_W+11:0] value;
    logic signed [LOG_W+11:0] product;
    value = (LOG_W + 12)'(db);
    product = (value <<< 9) + (value <<< 7) + (value <<< 5) + (value <<< 3) + 32;
    return (LOG_W + 2)'(product >>> 6);
  endfunction

  // 385 = 256 + 128 + 1
  function automatic logic signed [LOG_W+12:0] times_385(input logic signed [LOG_W+1:0] value);
    logic signed [LOG_W+12:0] wide;
    wide = (LOG_W + 13)'(value);
    return (wide <<< 8) + (wide <<< 7) + wide;
  endfunction

  assign snr_log = (LOG_W + 2)'(signal_log) - (LOG_W + 2)'(noise_log) - 32;
  assign threshold_off = db_to_log(10'(smooth_snr));
  assign threshold_three = db_to_log(10'(smooth_snr) - 10'sd10);
  assign snr_scaled = times_385(snr_log) + 128;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      snr_valid <= 1'b0;
    end else begin
      snr_valid <= 1'b0;
      if (abort) begin
        state <= ST_IDLE;
      end else begin
        case (state)
          ST_IDLE:
          if (order_count != '0 && order_valid[0] && have_t1[order_tag[0]] &&
              have_t2[order_tag[0]] && !start_flushed)
            state <= ST_SUM;
          ST_SUM: if (issue_done) state <= ST_SUM_WAIT;
          ST_SUM_WAIT: if (!power_busy) state <= ST_ALIGN;
          ST_ALIGN: if (align_valid) state <= ST_ALIGNED;
          ST_ALIGNED: state <= ST_NOISE;
          ST_NOISE: if (noise_valid) state <= ST_LEGACY;
          ST_LEGACY: if (issue_done) state <= ST_LEGACY_DRAIN;
          ST_LEGACY_DRAIN: if (credits == CREDIT_W'(OUT_DEPTH)) state <= ST_TRAIN_WAIT;
          ST_TRAIN_WAIT: if (noise_start) state <= ST_MIMO_START;
          ST_MIMO_START: state <= smooth_on ? ST_SMOOTH : ST_MIMO;
          ST_SMOOTH: if (issue_done) state <= ST_MIMO_DRAIN;
          ST_MIMO: if (issue_done) state <= ST_MIMO_DRAIN;
          ST_MIMO_DRAIN: if (credits == CREDIT_W'(OUT_DEPTH)) state <= ST_IDLE;
          default: state <= ST_IDLE;
        endcase
        if (state == ST_NOISE && noise_valid) snr_valid <= 1'b1;
      end
    end
  end

  assign finish = state == ST_MIMO_DRAIN && credits == CREDIT_W'(OUT_DEPTH) && !abort;

  always_ff @(posedge clk) begin
    case (state)
      ST_IDLE: begin
        current <= order_tag[0];
        sum_pass <= 1'b1;
        reads_per_pos <= 3'd2;
        pass_slot[0] <= t1_slot[order_tag[0]];
        pass_slot[1] <= t2_slot[order_tag[0]];
      end
      ST_NOISE:
      if (noise_valid) begin
        sum_pass <= 1'b0;
        ltf_shift <= 2'd1;
        out_nss <= '0;
        out_beamformed <= 1'b0;
        out_legacy <= 1'b1;
        snr_tag <= current;
        snr_db <= 12'(snr_scaled >>> 8);
        smooth_kernel <= snr_log >= threshold_off ? KERNEL_NONE :
            snr_log >= threshold_three ? KERNEL_THREE : KERNEL_FIVE;
      end
      ST_TRAIN_WAIT:
      if (noise_start) begin
        reads_per_pos <= ltf_count(nss_of[current]);
        ltf_shift <= nss_of[current] == '0 ? 2'd0 : nss_of[current] == 2'd1 ? 2'd1 : 2'd2;
        out_nss <= nss_of[current];
        out_beamformed <= beamformed_of[current];
        out_legacy <= 1'b0;
        smooth_on <= !beamformed_of[current] && smooth_kernel != KERNEL_NONE;
        five_taps <= smooth_kernel == KERNEL_FIVE;
        for (int n = 0; n < TRAIN_MAX; n++) pass_slot[n] <= train_slot[current][n];
      end
      default: ;
    endcase
  end

  // The estimate pass starts its reads before the noise variance is out. The
  // value lands three cycles after noise_start, which is still ahead of the
  // first beat of the pass, so we simply take it whenever it comes.
  always_ff @(posedge clk) begin
    if (noise_valid) out_noise <= noise_value;
  end

  // Cover removal, one add or subtract per stream and chain on every response.
  // The sum starts from the rounding term of the division by N_LTF, and the
  // last read of a position stores the scaled estimate in place of the sum,
  // which keeps the scaling off the path into the smoothing rotators.
  typedef logic signed [ACC_W-1:0] acc_t;

  acc_t [NUM_STREAMS-1:0][NUM_CHAINS-1:0] acc_re;
  acc_t [NUM_STREAMS-1:0][NUM_CHAINS-1:0] acc_im;
  acc_t round_half;

  assign round_half = (ACC_W'(1) << ltf_shift) >>> 1;

  // Divide by N_LTF and saturate
  function automatic acc_t scale_entry(input acc_t value, input logic [1:0] shift);
    acc_t shifted;
    shifted = value >>> shift;
    if (shifted > ACC_W'(2 ** (CH_W - 1) - 1)) return ACC_W'(2 ** (CH_W - 1) - 1);
    if (shifted < -ACC_W'(2 ** (CH_W - 1))) return -ACC_W'(2 ** (CH_W - 1));
    return shifted;
  endfunction

  always_ff @(posedge clk) begin
    if (response.valid && response.fetch && !response.sum) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          acc_t base_re;
          acc_t base_im;
          acc_t next_re;
          acc_t next_im;
          base_re = response.read == '0 ? round_half : acc_re[s][c];
          base_im = response.read == '0 ? round_half : acc_im[s][c];
          if (COVER_NEGATIVE[s][response.read] ^ LTF_NEGATIVE[response.bin]) begin
            next_re = base_re - ACC_W'(response_data[c].re);
            next_im = base_im - ACC_W'(response_data[c].im);
          end else begin
            next_re = base_re + ACC_W'(response_data[c].re);
            next_im = base_im + ACC_W'(response_data[c].im);
          end
          acc_re[s][c] <= response.last ? scale_entry(next_re, ltf_shift) : next_re;
          acc_im[s][c] <= response.last ? scale_entry(next_im, ltf_shift) : next_im;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) acc_ready <= 1'b0;
    else acc_ready <= response.valid && !response.sum && response.last;
  end

  typedef struct packed {
    logic             smooth;
    logic             present;
    logic             produce;
    logic             restart;
    logic [POS_W-1:0] place;
    logic [POS_W-1:0] pos;
  } step_t;

  step_t acc_step;

  always_ff @(posedge clk) begin
    if (response.valid) begin
      acc_step <= '{
          smooth: response.smooth,
          present: response.fetch,
          produce: response.produce,
          restart: response.restart,
          place: response.place,
          pos: response.pos
      };
    end
  end

  // Streams above N_ss carry zero
  matrix_t estimate;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (STREAM_W'(s) <= out_nss) begin
          estimate[s][c].re = CH_W'(acc_re[s][c]);
          estimate[s][c].im = CH_W'(acc_im[s][c]);
        end else begin
          estimate[s][c] = '0;
        end
      end
    end
  end

  // Smoothing
  dvr_chest_smooth #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS),
      .LANDING    (3),
      .ROT_A_W    (LANE_A_W),
      .ROT_B_W    (LANE_B_W)
  ) u_smooth (
      .clk(clk),
      .rst_n(rst_n),
      .cancel(abort),
      .five_taps(five_taps),
      .nss_m1(out_nss),
      .plan_fire(plan_fire),
      .plan_produce(walk_produce),
      .plan_relaxed(walk_beat < POS_W'(NUM_PILOT_SC - 1)),
      .plan_ready(plan_ready),
      .plan_can_wait(plan_can_wait),
      .rotate_use(rotate_use),
      .rotate_a(rotate_a),
      .rotate_b(rotate_b),
      .rotate_product(lane_product),
      .in_valid(acc_ready && acc_step.smooth),
      .in_present(acc_step.present),
      .in_restart(acc_step.restart),
      .in_produce(acc_step.produce),
      .in_place(acc_step.place),
      .in_beat(acc_step.pos),
      .in_data(estimate),
      .out_valid(smooth_valid),
      .out_beat(smooth_beat),
      .out_data(smooth_data)
  );

  // Output queue and pacing
  typedef struct packed {
    matrix_t          data;
    logic [POS_W-1:0] pos;
  } beat_t;

  beat_t queue_in;
  beat_t queue_out;
  logic queue_out_valid;
  // Credits keep the queue from filling, so its status is for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_in_ready;
  logic queue_empty;
  logic [CREDIT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PACE_W-1:0] pace;
  logic out_pilot;

  logic queue_push;

  assign queue_push = smooth_valid || (acc_ready && !acc_step.smooth);
  assign queue_in = smooth_valid ?
      '{data: smooth_data, pos: smooth_beat} :
      '{data: estimate, pos: acc_step.pos};

  dvr_chest_queue #(
      .WIDTH($bits(beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(abort),
      .in_valid(queue_push),
      .in_ready(queue_in_ready),
      .in_data(queue_in),
      .out_valid(queue_out_valid),
      .out_ready(out_fire),
      .out_data(queue_out),
      .empty(queue_empty),
      .count(queue_count)
  );

  assign out_pilot = queue_out.pos < POS_W'(NUM_PILOT_SC);
  assign out_fire  = chmat.valid && chmat.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) pace <= '0;
    else if (out_fire && !out_pilot) pace <= PACE_W'(2 * (int'(out_nss) + 1) - 1);
    else if (pace != '0) pace <= pace - 1'b1;
  end

  // A beat of a tag flushed in this cycle is withheld, so neither the prep nor
  // the tracker's pilot store takes it
  assign chmat.valid = queue_out_valid && (out_pilot || pace == '0) && !abort;
  assign chmat.data = queue_out.data;
  assign chmat.subcarrier = out_pilot ? SC_IDX_W'(queue_out.pos) :
      SC_IDX_W'(queue_out.pos - POS_W'(NUM_PILOT_SC));
  assign chmat.pilot = out_pilot;
  assign chmat.last = queue_out.pos == POS_W'(POSITIONS - 1);
  assign chmat.legacy = out_legacy;
  assign chmat.tag = current;
  assign chmat.nss_m1 = out_nss;
  assign chmat.beamformed = out_beamformed;
  assign chmat.noise_var = out_noise;

  // Pilot channels for the tracker, as they are handed over
  assign pilot_valid = out_fire && out_pilot;
  assign pilot_index = queue_out.pos[1:0];
  assign pilot_tag = current;
  assign pilot_legacy = out_legacy;
  assign pilot_nss_m1 = out_nss;
  assign pilot_data = queue_out.data;

endmodule
