// Chain front end. Sets taken by the strobe rule are checked for full-scale
// codes, cleared of DC per chain and, in narrow mode, decimated by 2; that
// raw stream goes to the AGC and detector with a clip flag from the codes as
// captured and a flag that every enabled chain's DC estimate has settled. A
// copy is derotated by the shared NCO and can drop or repeat one set on
// command before it goes to sync and the window buffer.
module dvr_fe
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int DC_SHIFT   = 7
) (
    input logic clk,
    input logic rst_n,

    // Live configuration
    input logic                  cfg_enable,
    input logic                  cfg_narrow,
    input logic [NUM_CHAINS-1:0] cfg_chain_mask,

    // Transceiver
    input logic [NUM_CHAINS-1:0]               adc_valid,
    input logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_i,
    input logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_q,

    // Control from AGC, acquisition, tracking and the window unit
    input  logic                     dc_hold,
    input  logic                     dc_loose,
    input  logic                     dc_rewind,
    input  logic                     dc_relearn,
    input  logic                     dc_raise,
    input  logic signed [FREQ_W-1:0] nco_freq,
    input  logic                     nco_jump_valid,
    input  logic signed [FREQ_W-1:0] nco_jump,
    input  logic                     nco_reset,
    input  logic                     slip_valid,
    input  logic                     slip_insert,
    output logic                     slip_ack,

    dvr_raw_if.src    raw_out,
    dvr_sample_if.src rot_out,

    // Counter increments
    output logic [NUM_CHAINS-1:0] sat_inc,
    output logic                  drop_inc
);

  localparam int MARK_W = $clog2(2 * STF_LEN);
  localparam logic signed [SAMPLE_W-1:0] CODE_MAX = SAMPLE_W'((1 <<< (SAMPLE_W - 1)) - 1);
  localparam logic signed [SAMPLE_W-1:0] CODE_MIN = SAMPLE_W'(1 <<< (SAMPLE_W - 1));

  logic narrow_last;
  logic [NUM_CHAINS-1:0] mask_last;
  logic restart;
  logic [NUM_CHAINS-1:0] dc_clear;
  logic [NUM_CHAINS-1:0] chain_settled;
  logic raw_clip;
  logic dc_settled;

  logic set_valid;
  sample_t [NUM_CHAINS-1:0] set_data;
  logic dc_valid;
  sample_t [NUM_CHAINS-1:0] dc_data;
  logic [NUM_CHAINS-1:0] halfband_valid;
  sample_t [NUM_CHAINS-1:0] halfband_data;

  logic raw_valid;
  sample_t [NUM_CHAINS-1:0] raw_data;
  logic [1:0] lookup_valid;
  sample_t [NUM_CHAINS-1:0] lookup_data[2];
  logic signed [15:0] cosine;
  logic signed [15:0] sine;

  logic rotated_valid;
  sample_t [NUM_CHAINS-1:0] rotated_data;
  // Marks the second copy of an inserted set for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic slip_repeat;
  /* verilator lint_on UNUSEDSIGNAL */

  // Restart on disable or a mode or mask change. The DC estimates belong to
  // the 20 MS/s capture of a chain, not to the mode or the enable, so they are
  // cleared only while their own chain is off. A re-enable keeps them, because a
  // fast start would learn from a packet that arrives during it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      narrow_last <= 1'b0;
      mask_last   <= '0;
    end else begin
      narrow_last <= cfg_narrow;
      mask_last   <= cfg_chain_mask;
    end
  end

  assign restart = !rst_n || !cfg_enable || cfg_chain_mask == '0
      || cfg_narrow != narrow_last || cfg_chain_mask != mask_last;

  assign dc_clear = ~cfg_chain_mask;

  // Set capture
  dvr_fe_strobe #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_strobe (
      .clk       (clk),
      .rst_n     (rst_n),
      .restart   (restart),
      .chain_mask(cfg_chain_mask),
      .adc_valid (adc_valid),
      .adc_i     (adc_i),
      .adc_q     (adc_q),
      .set_valid (set_valid),
      .set_data  (set_data),
      .drop_inc  (drop_inc)
  );

  // Saturation increments
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_saturation
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sat_inc[c] <= 1'b0;
      end else begin
        sat_inc[c] <= set_valid && !restart && cfg_chain_mask[c]
            && (set_data[c].re == CODE_MAX || set_data[c].re == CODE_MIN
                || set_data[c].im == CODE_MAX || set_data[c].im == CODE_MIN);
      end
    end
  end

  // DC removal and decimation per chain
  always_ff @(posedge clk) begin
    if (restart) begin
      dc_valid <= 1'b0;
    end else begin
      dc_valid <= set_valid;
    end
  end

  // Clip flags for the AGC. The half-band filter hides most clipping, so in
  // narrow mode the flag of a decimated set covers both captured sets that
  // complete it, 2o and 2o+1. A pair flag waits in a two-entry queue for its
  // output, because the next pair can complete before the filter is done.
  logic dc_clip;
  logic pair_odd;
  logic even_clip;
  logic [1:0] clip_queue;
  logic clip_write;
  logic clip_read;

  assign dc_clip = |sat_inc;

  always_ff @(posedge clk) begin
    if (restart) begin
      pair_odd   <= 1'b0;
      even_clip  <= 1'b0;
      clip_queue <= '0;
      clip_write <= 1'b0;
      clip_read  <= 1'b0;
    end else begin
      if (dc_valid && cfg_narrow) begin
        pair_odd <= !pair_odd;
        if (pair_odd) begin
          clip_queue[clip_write] <= even_clip || dc_clip;
          clip_write <= !clip_write;
        end else begin
          even_clip <= dc_clip;
        end
      end
      if (&halfband_valid) clip_read <= !clip_read;
    end
  end

  // The estimates learn the short training of a packet until it is detected,
  // so a snapshot is taken every STF_LEN unheld sets (2 x STF_LEN in narrow
  // mode, where the estimator still runs at 20 MS/s) and the detection
  // rewinds each estimate to the older snapshot, from before the packet.
  logic [MARK_W-1:0] mark_count;
  logic [MARK_W-1:0] mark_last;
  logic dc_mark;

  assign mark_last = cfg_narrow ? MARK_W'(2 * STF_LEN - 1) : MARK_W'(STF_LEN - 1);
  assign dc_mark   = set_valid && !dc_hold && mark_count == mark_last;

  always_ff @(posedge clk) begin
    if (restart || dc_rewind || dc_relearn) begin
      mark_count <= '0;
    end else if (set_valid && !dc_hold) begin
      mark_count <= dc_mark ? '0 : mark_count + 1'b1;
    end
  end

  // While an enabled chain makes its fast start, the settled chains pause
  logic starting;

  assign starting = |(~chain_settled & cfg_chain_mask);

  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain
    dvr_fe_dc #(
        .DC_SHIFT(DC_SHIFT)
    ) u_dc (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (dc_clear[c]),
        .hold      (dc_hold),
        .loose     (dc_loose),
        .pause     (starting),
        .relearn   (dc_relearn),
        .raise     (dc_raise),
        .watch     (restart),
        .mark      (dc_mark),
        .rewind    (dc_rewind),
        .in_valid  (set_valid),
        .in_sample (set_data[c]),
        .out_sample(dc_data[c]),
        .settled   (chain_settled[c])
    );

    dvr_fe_halfband u_halfband (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (restart),
        .in_valid  (dc_valid && cfg_narrow),
        .in_sample (dc_data[c]),
        .out_valid (halfband_valid[c]),
        .out_sample(halfband_data[c])
    );
  end

  // Raw output
  always_ff @(posedge clk) begin
    if (restart) begin
      raw_valid <= 1'b0;
    end else begin
      raw_valid <= cfg_narrow ? &halfband_valid : dc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (restart) begin
      raw_clip <= 1'b0;
    end else if (cfg_narrow ? &halfband_valid : dc_valid) begin
      raw_clip <= cfg_narrow ? clip_queue[clip_read] : dc_clip;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_narrow ? &halfband_valid : dc_valid) begin
      raw_data <= cfg_narrow ? halfband_data : dc_data;
    end
  end

  // Settled once the fast start of every enabled chain is done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dc_settled <= 1'b0;
    end else begin
      dc_settled <= cfg_chain_mask != '0 && &(chain_settled | ~cfg_chain_mask);
    end
  end

  assign raw_out.valid = raw_valid;
  assign raw_out.data = raw_data;
  assign raw_out.clip = raw_clip;
  assign raw_out.dc_settled = dc_settled;

  // NCO and aligned samples
  dvr_fe_nco u_nco (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (restart),
      .step       (raw_valid),
      .phase_reset(nco_reset),
      .freq       (nco_freq),
      .jump_valid (nco_jump_valid),
      .jump       (nco_jump),
      .cosine     (cosine),
      .sine       (sine)
  );

  always_ff @(posedge clk) begin
    if (restart) begin
      lookup_valid <= '0;
    end else begin
      lookup_valid <= {lookup_valid[0], raw_valid};
    end
  end

  always_ff @(posedge clk) begin
    lookup_data[0] <= raw_data;
    lookup_data[1] <= lookup_data[0];
  end

  // Derotation, two chains per complex multiplier
  dvr_fe_rotate #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (restart),
      .in_valid (lookup_valid[1]),
      .in_data  (lookup_data[1]),
      .cosine   (cosine),
      .sine     (sine),
      .out_valid(rotated_valid),
      .out_data (rotated_data)
  );

  // Drop or insert
  dvr_fe_slip #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_slip (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (restart),
      .in_valid   (rotated_valid),
      .in_data    (rotated_data),
      .slip_valid (slip_valid),
      .slip_insert(slip_insert),
      .slip_ack   (slip_ack),
      .out_valid  (rot_out.valid),
      .out_repeat (slip_repeat),
      .out_data   (rot_out.data)
  );

endmodule
