// AGC and packet detection. The correlator turns every settled sample set into
// a threshold decision and base-2 logarithms of |C|^2, the summed power and each
// chain's power; this module runs plateau qualification, the arming and re-arm
// rules, the gain law, RSSI, the coarse boundary from the falling edge of the
// correlation, and the power-rise and signal-loss monitors. Every gain change
// and the end of every packet restarts the correlator, so a plateau never spans
// two gains or the end of a packet, and the end of a body in a packet's tail
// keeps the search blind until its products have left the sums.
module dvr_agc_det
  import dvr_pkg::*;
#(
    parameter  int NUM_CHAINS = 4,
    localparam int CORR_W     = 32,
    localparam int LOG_W      = 12
) (
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */  // the acquisition and packet fields belong to other units
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    dvr_raw_if.dst raw_in,

    input logic room,
    input logic acq_timeout,
    input logic air_done,
    input logic air_left,
    input logic boundary_valid,
    input logic dc_restart,

    output logic [GAIN_W-1:0] rf_gain,

    output logic                       det_valid,
    output logic [          31:0]      det_index,
    output logic                       det_preempt,
    output logic [    GAIN_W-1:0]      det_gain,
    output logic [MAX_CHAINS-1:0][7:0] det_rssi,

    output logic                     coarse_valid,
    output logic        [      31:0] coarse_index,
    output logic signed [CORR_W-1:0] coarse_corr_re,
    output logic signed [CORR_W-1:0] coarse_corr_im,
    output logic signed [CORR_W-1:0] early_corr_re,
    output logic signed [CORR_W-1:0] early_corr_im,

    output logic lost_det,
    output logic long_plateau,
    output logic signal_loss,
    output logic loss_pending,

    output logic tail_active,
    output logic air_quiet
);

  localparam int LEVEL_W = LOG_W + 2;
  localparam int RUN_W = 9;
  localparam int AGE_W = 9;
  localparam int LOSS_W = 12;
  localparam int DB_W = 16;
  localparam int GAIN_MAX = (1 << GAIN_W) - 1;
  localparam int FALL_LIMIT = 320;
  localparam int PLATEAU_LIMIT = 200;
  localparam int SEARCH_HOLD = STF_LEN;
  localparam int WINDOW_HALF = 15;
  localparam int TAIL_W = 12;

  // A tail ends only after this many full sets in a row below the drop level,
  // because a 32-set window of OFDM data can dip 3 dB below the locked power
  // for a few sets
  localparam int TAIL_QUIET = 32;
  localparam int QUIET_W = $clog2(TAIL_QUIET);

  // After a body's end in a tail no plateau runs for this many sets, the
  // 16 sets of products that pair noise with the body's last sets and the
  // 32 sets that such a product stays in the sums
  localparam int BLIND_SETS = 48;
  localparam int BLIND_W = $clog2(BLIND_SETS + 1);

  // A falling edge hidden by the refill after the detection's gain change puts
  // the coarse boundary this many sets after the detection
  localparam int HIDDEN_OFFSET = 11;

  // A 3 dB drop, exactly one octave in log units
  localparam int TAIL_DROP_LOG = 32;

  // Air 12 dB under a packet's locked level is quiet. A short training learned
  // by the DC estimates leaves a residual about 18 dB under it.
  localparam int QUIET_DROP_LOG = 4 * TAIL_DROP_LOG;

  // The search floor is the mean log power of each block of FLOOR_BLOCK full
  // search sets off the air and outside tails and plateaus, and a set 3 dB
  // below it moves it down at once. Narrow mode's half-band filter passes 0.48
  // of white noise, so the floor moves by 3.2 dB there.
  localparam int FLOOR_BLOCK = 256;
  localparam int BLOCK_W = $clog2(FLOOR_BLOCK);
  localparam int FLOOR_W = LOG_W + 3;
  localparam int NARROW_LOG = 34;

  // 32 / (10 log10 2) and 10 log10 2 / 2, both scaled by 2^10
  localparam int LOG_PER_DB = 10885;
  localparam int DB16_PER_LOG = 1541;

  // 16 x 10 log10(32 x 2048^2): a 32-set sum of full-scale codes in 1/16 dB
  localparam int FULL_SCALE_DB16 = 1300;

  logic tick;
  logic [31:0] index;
  logic ready;
  logic full;
  logic above;
  logic saturated;
  logic [LOG_W-1:0] log_corr;
  logic [LOG_W-1:0] log_power;
  logic [NUM_CHAINS-1:0][LOG_W-1:0] log_chain;
  logic signed [CORR_W-1:0] history_re;
  logic signed [CORR_W-1:0] history_im;
  logic restart;
  logic coarse_active;
  logic refill_wait;

  dvr_agc_det_corr #(
      .NUM_CHAINS(NUM_CHAINS)
  ) corr (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (cfg.enable),
      .chain_mask   (cfg.chain_mask[NUM_CHAINS-1:0]),
      .threshold    (cfg.det_threshold),
      .restart      (restart),
      .hold_long    (coarse_active),
      .raw_in       (raw_in),
      .out_valid    (tick),
      .out_index    (index),
      .out_ready    (ready),
      .out_full     (full),
      .out_above    (above),
      .out_saturated(saturated),
      .out_log_corr (log_corr),
      .out_log_power(log_power),
      .out_log_chain(log_chain),
      .out_corr_re  (history_re),
      .out_corr_im  (history_im)
  );

  // Margins in log units. The search's plateau rule takes the live margin,
  // and the packet's monitors take the fields as they stood at its det_valid,
  // the cycle in which the register block takes the packet's snapshot.
  function automatic logic [LOG_W-1:0] margin_log(input logic [7:0] margin_db);
    return LOG_W'((22'(margin_db) * 22'(LOG_PER_DB) + 22'd512) >> 10);
  endfunction

  logic [LOG_W-1:0] preempt_log;
  logic [LOG_W-1:0] packet_preempt_log;
  logic [LOG_W-1:0] packet_loss_log;
  logic [7:0] packet_loss_time;

  always_ff @(posedge clk) begin
    preempt_log <= margin_log(cfg.preempt_margin);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_preempt_log <= '0;
      packet_loss_log <= '0;
      packet_loss_time <= '0;
    end else if (det_valid) begin
      packet_preempt_log <= margin_log(cfg.preempt_margin);
      packet_loss_log <= margin_log(cfg.loss_threshold);
      packet_loss_time <= cfg.loss_time;
    end
  end

  // Search restart on a mode or chain change
  logic [MAX_CHAINS-1:0] mask_seen;
  logic narrow_seen;
  logic mode_change;

  always_ff @(posedge clk) begin
    mask_seen   <= cfg.chain_mask;
    narrow_seen <= cfg.narrow;
  end

  assign mode_change = rst_n && (mask_seen != cfg.chain_mask || narrow_seen != cfg.narrow);

  // No search until the front end's DC estimates have settled, because the
  // residual of a fast start correlates at delay 16. The sums restart when
  // they settle, so no product from before takes part.
  logic settled_seen;
  logic settle_rise;
  logic searching;
  logic search_on;

  always_ff @(posedge clk) begin
    if (!rst_n) settled_seen <= 1'b0;
    else settled_seen <= raw_in.dc_settled;
  end

  assign settle_rise = raw_in.dc_settled && !settled_seen;
  assign searching   = cfg.enable && |cfg.chain_mask[NUM_CHAINS-1:0] && raw_in.dc_settled;
  assign search_on   = searching && !mode_change;

  // Per-set conditions
  logic signed [LEVEL_W-1:0] level_now;
  logic signed [LEVEL_W-1:0] level_det;
  logic [LOG_W:0] locked_log;
  logic [LOG_W:0] plateau_log;
  logic fell;
  logic rise_locked;
  logic rise_plateau;
  logic below_loss;
  logic [LOG_W:0] tail_log;
  logic tail_below;
  logic [LOG_W:0] tail_peak;
  logic body_end;
  logic quiet_now;
  logic [BLIND_W-1:0] blind_count;
  logic blind;
  logic signed [FLOOR_W-1:0] power_now;
  logic signed [FLOOR_W-1:0] floor_log;
  logic floor_known;
  logic floor_low;
  logic tail_unknown;

  assign level_now = LEVEL_W'(log_corr) - LEVEL_W'({log_power, 1'b0});
  assign fell = ready && !above;
  assign rise_locked = full && (LOG_W + 1)'(log_power) > locked_log + (LOG_W + 1)'(packet_preempt_log);
  assign rise_plateau = full && (LOG_W + 1)'(log_power) > plateau_log + (LOG_W + 1)'(preempt_log);
  assign below_loss = full && (LOG_W + 1)'(log_power) + (LOG_W + 1)'(packet_loss_log) < locked_log;
  assign power_now = $signed({3'b0, log_power});
  assign floor_low = floor_known && power_now <= floor_log + FLOOR_W'(TAIL_DROP_LOG);
  assign tail_below = full && (floor_low ||
      !tail_unknown && (LOG_W + 1)'(log_power) + (LOG_W + 1)'(TAIL_DROP_LOG) < tail_log);

  // The end of a body in a tail: a full set 3 dB under the highest one since
  // the tail started, the last gain change or the last such fall. Every
  // further 3 dB of the fall comes again, so the blind time runs from the
  // last of them.
  assign body_end = tail_active && tick && full &&
      (LOG_W + 1)'(log_power) + (LOG_W + 1)'(TAIL_DROP_LOG) < tail_peak;
  assign quiet_now = full && (LOG_W + 1)'(log_power) + (LOG_W + 1)'(QUIET_DROP_LOG) < tail_log;
  assign blind = body_end || blind_count != '0;

  // Plateau tracking
  logic [RUN_W-1:0] run;
  logic [RUN_W-1:0] run_next;
  logic qualified;
  logic long_done;
  logic plateau_restart;
  logic qualify_now;
  logic [RUN_W-1:0] plateau_length;

  assign plateau_length  = (cfg.det_plateau == 0) ? RUN_W'(1) : RUN_W'(cfg.det_plateau);
  assign plateau_restart = above && qualified && rise_plateau;

  always_comb begin
    if (!above) run_next = '0;
    else if (plateau_restart) run_next = RUN_W'(1);
    else if (run == '1) run_next = run;
    else run_next = run + 1'b1;
  end

  assign qualify_now = above && !blind && !(qualified && !plateau_restart) &&
      run_next == plateau_length;

  // Detection decisions
  logic on_air;
  logic latch;
  logic wait_rearm;
  logic pending_take;
  logic take_new;
  logic take_progress;
  logic take_preempt;
  logic held;

  assign take_new = qualify_now && !on_air && !wait_rearm;
  assign take_progress = pending_take && above && qualified && !plateau_restart && !long_done;
  assign take_preempt = qualify_now && on_air && rise_locked;
  assign held = tick && ready && search_on && !blind &&
      (take_new || take_progress || take_preempt);

  // Gain law and RSSI, two cycles after the deciding set
  logic decide1;
  logic preempt1;
  logic [31:0] index1;
  logic [NUM_CHAINS-1:0][LOG_W-1:0] log_chain1;
  logic [LOG_W-1:0] strongest1;
  logic [LOG_W:0] power_log1;
  logic signed [DB_W-1:0] gain_db16_2;
  logic signed [DB_W-1:0] delta16_2;
  logic signed [DB_W-1:0] delta2;
  logic signed [DB_W-1:0] gain_sum2;
  logic [GAIN_W-1:0] gain_target2;
  logic signed [DB_W-1:0] delta_hold;
  logic hold_done;
  logic rise_check;
  logic rise1;
  logic [GAIN_W-1:0] rise_gain;

  function automatic logic [LOG_W:0] log_step(input logic signed [DB_W-1:0] step_db);
    return (LOG_W + 1)'((32'(step_db) * 32'(LOG_PER_DB) + 32'sd512) >>> 10);
  endfunction

  function automatic logic signed [DB_W-1:0] to_db16(input logic [LOG_W-1:0] value);
    return DB_W'((24'(value) * 24'(DB16_PER_LOG) + 24'd512) >> 10);
  endfunction

  always_comb begin
    strongest1 = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (cfg.chain_mask[c] && log_chain[c] > strongest1) strongest1 = log_chain[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide1 <= 1'b0;
    end else begin
      decide1 <= held && room;
    end
  end

  always_ff @(posedge clk) begin
    if (held) begin
      preempt1 <= take_preempt;
      index1 <= index;
      log_chain1 <= log_chain;
      power_log1 <= (LOG_W + 1)'(log_power);
    end
    if (held || rise_check) gain_db16_2 <= to_db16(strongest1) - DB_W'(FULL_SCALE_DB16);
  end

  assign delta16_2 = -DB_W'({cfg.agc_target, 4'd0}) - gain_db16_2;
  assign delta2 = (delta16_2 + DB_W'(8)) >>> 4;
  assign gain_sum2 = DB_W'(rf_gain) + delta2;

  always_comb begin
    if (gain_sum2 < 0) gain_target2 = '0;
    else if (gain_sum2 > DB_W'(GAIN_MAX)) gain_target2 = GAIN_W'(GAIN_MAX);
    else gain_target2 = GAIN_W'(gain_sum2);
  end

  function automatic logic [7:0] rssi_of(input logic [LOG_W-1:0] value,
                                         input logic [GAIN_W-1:0] gain);
    logic signed [DB_W-1:0] level16;
    logic signed [DB_W-1:0] level;
    level16 = to_db16(value) - DB_W'(FULL_SCALE_DB16) - DB_W'({gain, 4'd0}) + DB_W'(64 * 16);
    level   = (level16 + DB_W'(8)) >>> 4;
    if (level > 127) return 8'sd127;
    if (level < -127) return -8'sd127;
    return level[7:0];
  endfunction

  // Output of the detection, with RSSI at the gain the powers were measured with.
  // A restart of the search drops a detection in flight, even in the cycle it
  // is issued, because packet control would put it on air after the restart.
  logic issue;
  logic issue_preempt;
  logic det_after;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue <= 1'b0;
      issue_preempt <= 1'b0;
      det_after <= 1'b0;
    end else begin
      issue <= decide1 && search_on;
      issue_preempt <= decide1 && preempt1;
      det_after <= det_valid;
    end
  end

  assign det_valid   = issue && search_on;
  assign det_preempt = det_valid && issue_preempt;

  always_ff @(posedge clk) begin
    if (decide1) begin
      det_index  <= index1;
      det_gain   <= gain_target2;
      delta_hold <= DB_W'(gain_target2) - DB_W'(rf_gain);
      det_rssi   <= {MAX_CHAINS{RSSI_ABSENT}};
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (cfg.chain_mask[c]) det_rssi[c] <= rssi_of(log_chain1[c], rf_gain);
      end
    end
  end

  // Search and packet state
  logic [AGE_W-1:0] det_age;
  logic [RUN_W-1:0] run_at_det;
  logic [LOSS_W-1:0] loss_count;
  logic loss_done;
  logic loss_armed;
  logic gain_change;
  logic [GAIN_W-1:0] gain_next;
  logic [7:0] since_change;
  logic falling_edge;
  logic tail_seen;
  logic [TAIL_W-1:0] tail_age;
  logic tail_end;
  logic [QUIET_W-1:0] tail_quiet;
  logic tail_drop;
  logic search_was_on;
  logic search_start;

  // Closes of the packet on air. A taken detection stays on air whatever
  // closes in flight, because packet control puts it on air at det_valid. Up
  // to det_valid a timeout or air_done is the previous packet's, and so is
  // air_done in the next cycle, which packet control registers.
  logic in_flight;
  logic timeout_close;
  logic done_close;

  assign in_flight = (held && room) || decide1 || det_valid;
  assign timeout_close = acq_timeout && on_air && !in_flight;
  assign done_close = air_done && on_air && !in_flight && !det_after;

  // Search floor. A mode or mask change moves it by the change in noise
  // bandwidth and chain count, so that it holds across a disable or a restart
  // of the search.
  function automatic logic signed [FLOOR_W-1:0] chains_log(input logic [NUM_CHAINS-1:0] mask);
    int count;
    count = 0;
    for (int c = 0; c < NUM_CHAINS; c++) count += int'(mask[c]);
    case (count)
      0, 1: return FLOOR_W'(0);
      2: return FLOOR_W'(32);
      3: return FLOOR_W'(51);
      default: return FLOOR_W'(64);
    endcase
  endfunction

  function automatic logic signed [FLOOR_W-1:0] mode_log(input logic [NUM_CHAINS-1:0] mask,
                                                         input logic narrow);
    return chains_log(mask) - (narrow ? FLOOR_W'(NARROW_LOG) : FLOOR_W'(0));
  endfunction

  logic floor_sample;
  logic floor_drop;
  logic block_sample;
  logic block_done;
  logic [BLOCK_W-1:0] block_count;
  logic [LOG_W+BLOCK_W-1:0] block_sum;
  logic [LOG_W+BLOCK_W-1:0] block_total;
  logic signed [FLOOR_W-1:0] floor_next;
  logic signed [FLOOR_W-1:0] gain_step;
  logic signed [FLOOR_W-1:0] mode_seen_log;
  logic signed [FLOOR_W-1:0] mode_floor;

  assign floor_sample = tick && full && search_on && !on_air && !in_flight;
  assign floor_drop = floor_sample && floor_known && power_now + FLOOR_W'(TAIL_DROP_LOG) < floor_log;
  assign block_sample = floor_sample && !tail_active && !above;
  assign block_done = block_sample && block_count == '1;
  assign block_total = block_sum + (LOG_W + BLOCK_W)'(log_power);

  // Floor after a mode change. Such a cycle samples nothing and sets the
  // search gain, so we build its floor beside the gain law's path, from the
  // registers and the cfg fields alone, and select it last.
  assign mode_seen_log = mode_log(mask_seen[NUM_CHAINS-1:0], narrow_seen);
  assign mode_floor = floor_log - mode_seen_log +
      FLOOR_W'($signed(log_step(DB_W'(cfg.agc_search_gain) - DB_W'(rf_gain)))) +
      mode_log(cfg.chain_mask[NUM_CHAINS-1:0], cfg.narrow);

  // The step is zero without a gain change
  assign gain_step = FLOOR_W'($signed(log_step(DB_W'(gain_next) - DB_W'(rf_gain))));

  always_comb begin
    floor_next = floor_log;
    if (floor_drop) floor_next = power_now;
    else if (block_done) floor_next = $signed({3'b0, block_total[LOG_W+BLOCK_W-1:BLOCK_W]});
    floor_next = floor_next + gain_step;
    if (mode_change) floor_next = mode_floor;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_known <= 1'b0;
      floor_log <= '0;
      block_count <= '0;
      block_sum <= '0;
    end else begin
      floor_log <= floor_next;
      if (block_done && !floor_drop) floor_known <= 1'b1;
      if (mode_change && cfg.chain_mask[NUM_CHAINS-1:0] == '0) floor_known <= 1'b0;

      if (gain_change || mode_change || floor_drop) begin
        block_count <= '0;
        block_sum <= '0;
      end else if (block_sample) begin
        block_count <= block_count + 1'b1;
        block_sum <= block_done ? '0 : block_total;
      end
    end
  end

  // Any start of the search can find a packet already on air, so it starts a
  // tail of an unknown packet, which only the floor can end
  always_ff @(posedge clk) begin
    if (!rst_n) search_was_on <= 1'b0;
    else search_was_on <= search_on;
  end

  assign search_start = search_on && !search_was_on && floor_known;

  // A tail ends once the power has stayed 3 dB below the locked level, or
  // within 3 dB of the floor, for TAIL_QUIET full sets in a row. Its age ends
  // it only when no full set showed more, because a packet body can last far
  // longer than 2^TAIL_W sets.
  assign tail_drop = tail_below && tail_quiet == QUIET_W'(TAIL_QUIET - 1);
  assign tail_end = tail_active && tick && (tail_drop || tail_age == '1 && !tail_seen);

  assign falling_edge = tick && coarse_active && ready && level_now < level_det - LEVEL_W'(64);

  // The power has been below the loss level since the last tick or longer
  assign loss_pending = loss_count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || !searching || mode_change) begin
      run <= '0;
      qualified <= 1'b0;
      long_done <= 1'b0;
      on_air <= 1'b0;
      latch <= 1'b0;
      wait_rearm <= 1'b0;
      pending_take <= 1'b0;
      coarse_active <= 1'b0;
      refill_wait <= 1'b0;
      det_age <= '0;
      run_at_det <= '0;
      level_det <= '0;
      locked_log <= '0;
      plateau_log <= '0;
      loss_count <= '0;
      loss_done <= 1'b0;
      loss_armed <= 1'b0;
      tail_active <= 1'b0;
      tail_seen <= 1'b0;
      tail_age <= '0;
      tail_log <= '0;
      tail_quiet <= '0;
      tail_unknown <= 1'b0;
      tail_peak <= '0;
      blind_count <= '0;
      air_quiet <= 1'b0;
    end else begin
      // A plateau is held, not ended, while the correlator refills after a gain change
      if (tick && ready) begin
        run <= blind ? '0 : run_next;
        if (!above || plateau_restart) qualified <= 1'b0;
        if (qualify_now) begin
          qualified   <= 1'b1;
          plateau_log <= (LOG_W + 1)'(log_power);
        end
        if (fell || plateau_restart) long_done <= 1'b0;
        if (above && run_next > RUN_W'(STF_LEN) && !long_done) long_done <= 1'b1;
      end
      if (gain_change && !(tick && ready && qualify_now)) begin
        plateau_log <= plateau_log + log_step(DB_W'(gain_next) - DB_W'(rf_gain));
      end

      if (tick) begin
        if (on_air && (fell || rise_locked)) latch <= 1'b1;
        if (wait_rearm && (fell || rise_locked)) wait_rearm <= 1'b0;
        pending_take <= 1'b0;

        // Falling edge search
        if (coarse_active) begin
          det_age <= det_age + 1'b1;
          if (falling_edge || det_age == AGE_W'(FALL_LIMIT)) coarse_active <= 1'b0;
        end
        if (ready) refill_wait <= 1'b0;

        // Signal loss, counted from the fine boundary
        if (on_air && loss_armed && below_loss) begin
          if (loss_count != '1) loss_count <= loss_count + 1'b1;
        end else begin
          loss_count <= '0;
        end
        if (!on_air) loss_done <= 1'b0;
        else if (signal_loss) loss_done <= 1'b1;
      end

      // A boundary with a detection in flight is the replaced packet's, because
      // acquisition starts the new packet's search at det_valid
      if (boundary_valid && on_air && !in_flight) loss_armed <= 1'b1;

      // The detection's gain change blinds the correlator for about 45 sets
      if (restart && coarse_active) refill_wait <= 1'b1;

      // A taken plateau
      if (held && room) begin
        on_air <= 1'b1;
        latch <= 1'b0;
        wait_rearm <= 1'b0;
        coarse_active <= 1'b1;
        det_age <= '0;
        run_at_det <= run_next;
        level_det <= level_now;
        loss_count <= '0;
        loss_done <= 1'b0;
        loss_armed <= 1'b0;
      end

      // The reference power follows the gain set at detection
      if (det_valid) begin
        locked_log <= power_log1 + log_step(delta_hold);
      end

      // Packet tail. A packet that timed out or was closed early is still on
      // air, and the DC estimates must not learn it. One that left the air at
      // its end has no tail. The locked level follows every gain change.
      if (gain_change) tail_log <= tail_log + log_step(DB_W'(gain_next) - DB_W'(rf_gain));
      if (det_valid) tail_log <= power_log1 + log_step(delta_hold);
      if (tail_active && tick) begin
        if (tail_age != '1) tail_age <= tail_age + 1'b1;
        if (full && !tail_below) tail_seen <= 1'b1;
        tail_quiet <= tail_below ? tail_quiet + 1'b1 : '0;
      end
      if (tail_end) tail_active <= 1'b0;
      if (timeout_close || done_close && !air_left) begin
        tail_active <= 1'b1;
        tail_seen <= 1'b0;
        tail_age <= '0;
        tail_quiet <= '0;
        tail_unknown <= 1'b0;
      end
      if (search_start) begin
        tail_active <= 1'b1;
        tail_seen <= 1'b0;
        tail_age <= '0;
        tail_quiet <= '0;
        tail_unknown <= 1'b1;
      end

      // Body's end and the blind time after it
      if (tail_active && tick && full && (body_end || (LOG_W + 1)'(log_power) > tail_peak)) begin
        tail_peak <= (LOG_W + 1)'(log_power);
      end
      if (gain_change || timeout_close || done_close || search_start || held && !room) begin
        tail_peak <= '0;
      end
      if (body_end) blind_count <= BLIND_W'(BLIND_SETS);
      else if (tick && blind_count != '0) blind_count <= blind_count - 1'b1;

      // Quiet air under a packet on air or its tail, where the DC estimates
      // need not be held. A tail of an unknown packet has no locked level.
      if (held || det_valid) air_quiet <= 1'b0;
      else if (tick) air_quiet <= quiet_now && (on_air || tail_active && !tail_unknown);

      // A lost packet is not followed either, so its tail starts from the lost
      // plateau's level
      if (held && !room && !on_air) begin
        tail_active <= 1'b1;
        tail_seen <= 1'b0;
        tail_age <= '0;
        tail_quiet <= '0;
        tail_unknown <= 1'b0;
        tail_log <= (LOG_W + 1)'(log_power);
      end
      if (held && room) tail_active <= 1'b0;

      if (timeout_close) begin
        on_air <= 1'b0;
        coarse_active <= 1'b0;
        pending_take <= latch;
        wait_rearm <= !latch;
      end
      if (done_close) begin
        on_air <= 1'b0;
        coarse_active <= 1'b0;
        wait_rearm <= 1'b0;
      end
    end
  end

  // Event strobes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_det <= 1'b0;
      long_plateau <= 1'b0;
      signal_loss <= 1'b0;
      coarse_valid <= 1'b0;
    end else begin
      lost_det <= held && !room;
      long_plateau <= tick && ready && searching && !mode_change && above && run_next > RUN_W'(STF_LEN) &&
          !long_done;
      signal_loss <= tick && on_air && !loss_done && loss_count == LOSS_W'({packet_loss_time, 4'd0}) - 1'b1 &&
          below_loss && packet_loss_time != 0;
      coarse_valid <= falling_edge && det_age + AGE_W'(run_at_det) <= AGE_W'(PLATEAU_LIMIT) &&
          det_age < AGE_W'(FALL_LIMIT);
    end
  end

  // The coarse sum so far, for the early estimates of acquisition
  assign early_corr_re = history_re;
  assign early_corr_im = history_im;

  always_ff @(posedge clk) begin
    if (falling_edge) begin
      coarse_index   <= refill_wait ? det_index + HIDDEN_OFFSET : index - WINDOW_HALF;
      coarse_corr_re <= history_re;
      coarse_corr_im <= history_im;
    end
  end

  // Gain control. A gain above the search gain returns to it once the search
  // has waited SEARCH_HOLD sets. A gain below it rises one cycle later to the
  // gain law's value, at most the search gain, so a continuous signal that
  // clips at the search gain keeps the gain that puts it at the target.
  assign hold_done  = tick && !on_air && since_change == 8'(SEARCH_HOLD) && !held;
  assign rise_check = hold_done && full && rf_gain < cfg.agc_search_gain;
  assign rise_gain  = (gain_target2 < cfg.agc_search_gain) ? gain_target2 : cfg.agc_search_gain;

  always_ff @(posedge clk) begin
    if (!rst_n) rise1 <= 1'b0;
    else rise1 <= rise_check && search_on && !saturated;
  end

  always_comb begin
    gain_next = rf_gain;
    if (!cfg.enable || mode_change || done_close) begin
      gain_next = cfg.agc_search_gain;
    end else if (det_valid) begin
      gain_next = det_gain;
    end else if (tick && !on_air && saturated) begin
      gain_next = (rf_gain > GAIN_W'(cfg.sat_step)) ? rf_gain - GAIN_W'(cfg.sat_step) : '0;
    end else if (hold_done && rf_gain > cfg.agc_search_gain) begin
      gain_next = cfg.agc_search_gain;
    end else if (rise1 && !on_air && rise_gain > rf_gain) begin
      gain_next = rise_gain;
    end
  end

  assign gain_change = gain_next != rf_gain;

  // Restart in the cycle of the change, so no set taken at the old gain is
  // decided on after it. The end of a packet restarts as well when its gain was
  // the search gain, because products of noise against the packet's last sets,
  // normalized by the noise power alone, would qualify a plateau. A body that
  // ends in a tail makes the search blind instead (above). The receiver
  // restarts the search as well when the DC estimates relearn at the end of a
  // hold, so that no set with the estimate that the relearn discards is
  // decided on. Under a packet on air only a rise over its locked level is
  // taken, which no residual can give, so the falling edge search and the
  // loss monitor keep their sums there.
  assign restart = rst_n && (((gain_change || done_close || settle_rise || dc_restart && !on_air) &&
      cfg.enable) || mode_change);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rf_gain <= GAIN_RESET;
      since_change <= '0;
    end else begin
      rf_gain <= gain_next;
      if (gain_change || on_air || qualify_now && tick && ready || rise1) since_change <= '0;
      else if (tick && since_change != 8'(SEARCH_HOLD)) since_change <= since_change + 1'b1;
    end
  end

endmodule
