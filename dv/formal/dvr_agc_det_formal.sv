// Re-arm rules of the detector, its agreement with packet control on the
// packet on air and the start of its loss monitor, with the correlator cut
// out, so its set strobe, flags and logarithms are free inputs. Packet control is played by its contract: a
// detection goes on air at det_valid and stays until acq_timeout or a close,
// which air_done follows one cycle later, with air_left when air_end marked the
// close as the packet leaving the air at its end.
module dvr_agc_det_formal
  import dvr_pkg::*;
#(
    parameter bit STRENGTHEN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input cfg_t          cfg,
    input logic          raw_valid,
    input sample_t [1:0] raw_data,
    input logic          raw_clip,
    input logic          raw_dc_settled,
    input logic          room,
    input logic          acq_timeout,
    input logic          air_close,
    input logic          air_end,
    input logic          boundary_valid,
    input logic          dc_restart
);

  localparam int NUM_CHAINS = 2;
  localparam int REARM_CYCLES = 120;

  dvr_raw_if #(.NUM_CHAINS(NUM_CHAINS)) raw_in ();

  assign raw_in.valid = raw_valid;
  assign raw_in.data = raw_data;
  assign raw_in.clip = raw_clip;
  assign raw_in.dc_settled = raw_dc_settled;

  logic [GAIN_W-1:0] rf_gain;
  logic det_valid;
  logic [31:0] det_index;
  logic det_preempt;
  logic [GAIN_W-1:0] det_gain;
  logic [MAX_CHAINS-1:0][7:0] det_rssi;
  logic coarse_valid;
  logic [31:0] coarse_index;
  logic signed [31:0] coarse_corr_re;
  logic signed [31:0] coarse_corr_im;
  logic lost_det;
  logic long_plateau;
  logic signal_loss;
  logic tail_active;
  logic air_quiet;
  logic air_done;
  logic air_left;

  dvr_agc_det #(
      .NUM_CHAINS(NUM_CHAINS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .raw_in        (raw_in),
      .room          (room),
      .acq_timeout   (acq_timeout),
      .air_done      (air_done),
      .air_left      (air_left),
      .boundary_valid(boundary_valid),
      .dc_restart    (dc_restart),
      .rf_gain       (rf_gain),
      .det_valid     (det_valid),
      .det_index     (det_index),
      .det_preempt   (det_preempt),
      .det_gain      (det_gain),
      .det_rssi      (det_rssi),
      .coarse_valid  (coarse_valid),
      .coarse_index  (coarse_index),
      .coarse_corr_re(coarse_corr_re),
      .coarse_corr_im(coarse_corr_im),
      .lost_det      (lost_det),
      .long_plateau  (long_plateau),
      .signal_loss   (signal_loss),
      .tail_active   (tail_active),
      .air_quiet     (air_quiet)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // Correlator contract: one set per 3 cycles, a full set is ready, and once a
  // set is ready every later one is until the correlator restarts
  logic tick_1;
  logic tick_2;
  logic ready_seen;

  always_ff @(posedge clk) begin
    tick_1 <= dut.tick;
    tick_2 <= tick_1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !cfg.enable || dut.restart) ready_seen <= 1'b0;
    else if (dut.tick && dut.ready) ready_seen <= 1'b1;
  end

  // The DC relearn's restart is a free input, so it can come between a
  // timeout and the next set, and the pending plateau is then dropped
  logic restart_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) restart_pending <= 1'b0;
    else if (dut.restart) restart_pending <= 1'b1;
    else if (dut.timeout_close) restart_pending <= 1'b0;
  end

  // Packet control. It takes every detection, also in the cycle of a restart
  // or a close, and a restart of the search closes the packet on air. A close
  // other than the timeout raises air_done in the next cycle.
  logic searching;
  logic pkt_on_air;

  assign searching = cfg.enable && |cfg.chain_mask[NUM_CHAINS-1:0] && raw_dc_settled &&
      !dut.mode_change;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pkt_on_air <= 1'b0;
      air_done   <= 1'b0;
      air_left   <= 1'b0;
    end else begin
      air_done <= pkt_on_air && !acq_timeout && (air_close || !searching);
      air_left <= pkt_on_air && !acq_timeout && air_close && searching && air_end;
      if (det_valid) pkt_on_air <= 1'b1;
      else if (acq_timeout || air_close || !searching) pkt_on_air <= 1'b0;
    end
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (started && rst_n) begin
      if (dut.tick) assume (!tick_1 && !tick_2);
      if (dut.full) assume (dut.ready);
      if (dut.tick && ready_seen) assume (dut.ready);
      if (acq_timeout) assume (pkt_on_air);
    end
  end

  // A plateau taken as a detection, and the cycles until its det_valid. A
  // close in those cycles, or air_done in the cycle after det_valid, is the
  // previous packet's and leaves the new one on air.
  logic taking;
  logic taken_1;
  logic taken_2;
  logic det_valid_1;
  logic replaced;
  logic timeout_counts;
  logic done_counts;

  assign taking = dut.held && room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_1 <= 1'b0;
      taken_2 <= 1'b0;
      det_valid_1 <= 1'b0;
    end else begin
      taken_1 <= taking;
      taken_2 <= taken_1;
      det_valid_1 <= det_valid;
    end
  end

  assign replaced = taking || taken_1 || det_valid;
  assign timeout_counts = acq_timeout && !replaced;
  assign done_counts = air_done && !replaced && !det_valid_1;

  // The loss monitor starts at the packet's own fine boundary. A boundary with
  // a detection in flight belongs to the packet that the detection replaces.
  logic own_boundary;

  always_ff @(posedge clk) begin
    if (!rst_n || !searching || taking) own_boundary <= 1'b0;
    else if (boundary_valid && dut.on_air && !taken_1 && !det_valid) own_boundary <= 1'b1;
  end

  // Fall of the correlation below its threshold, or rise of the power above
  // the locked level, at a set
  logic fall_or_rise;

  assign fall_or_rise = dut.tick && ((dut.ready && !dut.above) || dut.rise_locked);

  // Model of the re-arm rule. A fall or rise in the cycle of the timeout
  // itself is neither latched nor ends the wait, so there we check neither.
  logic latched;
  logic waiting;
  logic armed_model;
  logic armed;
  logic waiting_1;
  logic waiting_2;
  logic [7:0] rearm_wait;

  assign armed = !dut.on_air && !dut.wait_rearm;

  always_ff @(posedge clk) begin
    if (!rst_n || !searching) begin
      latched <= 1'b0;
      waiting <= 1'b0;
      armed_model <= 1'b1;
      rearm_wait <= '0;
    end else begin
      if (pkt_on_air && fall_or_rise) latched <= 1'b1;
      if (waiting && fall_or_rise) begin
        waiting <= 1'b0;
        armed_model <= 1'b1;
      end
      if (timeout_counts) begin
        waiting <= !latched && !fall_or_rise;
        armed_model <= latched;
      end
      if (done_counts) begin
        armed_model <= 1'b1;
        rearm_wait  <= 8'd1;
      end else if (rearm_wait != '0 && !armed) begin
        rearm_wait <= rearm_wait + 1'b1;
      end else begin
        rearm_wait <= '0;
      end
      if (taking) begin
        latched <= 1'b0;
        waiting <= 1'b0;
        armed_model <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_1 <= 1'b0;
      waiting_2 <= 1'b0;
    end else begin
      waiting_1 <= waiting;
      waiting_2 <= waiting_1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      // Armed again within 2 us of air_done, and at once after a timeout that
      // followed a fall or rise, or at the first fall or rise after it
      assert (rearm_wait < 8'(REARM_CYCLES));
      if (searching && armed_model) assert (armed);

      // No detection and no lost one while nothing fell or rose since the
      // timeout
      if (det_valid) assert (!waiting_2);
      if (lost_det) assert (!waiting_1);

      // The detector is on air exactly while packet control is, apart from a
      // detection in flight and the cycle of air_done, and a detection while
      // a packet is on air preempts it
      if (pkt_on_air) assert (dut.on_air);
      if (dut.on_air) assert (pkt_on_air || taken_1 || taken_2 || air_done);
      if (det_valid && pkt_on_air) assert (det_preempt);

      // A plateau pending after a timeout is decided at the next set, which
      // is ready unless a restart came in between
      if (dut.pending_take && dut.tick) assert (dut.ready || restart_pending);

      // Loss counted only after the packet's own boundary
      if (dut.loss_armed) assert (own_boundary);

      if (STRENGTHEN) begin
        if (rearm_wait != '0) assert (rearm_wait == 8'd1 && armed);
        if (waiting) begin
          assert (!armed_model && dut.wait_rearm && !dut.on_air && !pkt_on_air && !dut.pending_take);
        end
        if (pkt_on_air) assert (dut.on_air && !armed_model && !waiting && latched == dut.latch);
        if (dut.on_air) assert (!dut.pending_take && !dut.wait_rearm && !dut.tail_active);
        assert (dut.decide1 == taken_1);
        if (dut.pending_take) assert (ready_seen || restart_pending);
        if (dut.on_air && dut.latch) assert (ready_seen);
        if (dut.issue) assert (taken_2);
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (waiting && fall_or_rise);
      cover (dut.pending_take && armed_model && !pkt_on_air);
      cover (rearm_wait == 8'd1 && armed);
      cover (acq_timeout && pkt_on_air && (taken_1 || det_valid));
      cover (air_done && det_valid_1 && pkt_on_air);
      cover (dut.issue && !det_valid);
      cover (dut.pending_take && dut.tick && dut.saturated && dut.above);
      cover (dut.pending_take && dut.tick && restart_pending && !dut.ready);
      cover (boundary_valid && dut.on_air && (taken_1 || det_valid) && !own_boundary);
    end
  end

endmodule
