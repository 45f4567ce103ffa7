// Re-arm rules of the detector with the correlator cut out, so its set strobe,
// flags and logarithms are free inputs. Packet control is played by its
// contract: a detection is on air until acq_timeout or air_done.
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
    input logic          room,
    input logic          acq_timeout,
    input logic          air_done,
    input logic          boundary_valid
);

  localparam int NUM_CHAINS = 2;
  localparam int REARM_CYCLES = 120;

  dvr_sample_if #(.NUM_CHAINS(NUM_CHAINS)) raw_in ();

  assign raw_in.valid = raw_valid;
  assign raw_in.data  = raw_data;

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
      .boundary_valid(boundary_valid),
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
      .tail_active   (tail_active)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // Correlator contract: one set per 3 cycles, a full set is ready
  logic tick_1;
  logic tick_2;

  always_ff @(posedge clk) begin
    tick_1 <= dut.tick;
    tick_2 <= tick_1;
  end

  // Packet control: a detection is on air until its timeout or air_done, and a
  // restart of the search closes it
  logic searching;
  logic pkt_on_air;

  assign searching = cfg.enable && |cfg.chain_mask[NUM_CHAINS-1:0] && !dut.mode_change;

  always_ff @(posedge clk) begin
    if (!rst_n || !searching) pkt_on_air <= 1'b0;
    else if (det_valid) pkt_on_air <= 1'b1;
    else if (acq_timeout || air_done) pkt_on_air <= 1'b0;
  end

  // Two races are left out, see the unit page. Neither a close of the packet
  // on air nor a restart of the search may come between a decision and its
  // detection, because either way the detection comes out after the detector
  // has left the air.
  always_comb begin
    if (!started) assume (!rst_n);
    if (started && rst_n) begin
      if (dut.tick) assume (!tick_1 && !tick_2);
      if (dut.full) assume (dut.ready);
      if (acq_timeout || air_done) assume (pkt_on_air && !(acq_timeout && air_done));
      if (acq_timeout || air_done) assume (!dut.held && !dut.decide1 && !det_valid);
      if (!searching) assume (!dut.held && !dut.decide1 && !det_valid);
    end
  end

  // A plateau taken as a detection
  logic taking;

  assign taking = dut.held && room;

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
      if (acq_timeout) begin
        waiting <= !latched && !fall_or_rise;
        armed_model <= latched;
      end
      if (air_done) begin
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

      if (STRENGTHEN) begin
        if (rearm_wait != '0) assert (rearm_wait == 8'd1 && armed);
        if (waiting) begin
          assert (!armed_model && dut.wait_rearm && !dut.on_air && !pkt_on_air && !dut.pending_take);
        end
        if (pkt_on_air) assert (dut.on_air && !armed_model && !waiting && latched == dut.latch);
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (waiting && fall_or_rise);
      cover (dut.pending_take && armed_model && !pkt_on_air);
      cover (rearm_wait == 8'd1 && armed);
    end
  end

endmodule
