// Dover-RX receiver top level. Samples run from the front end through AGC,
// detection and acquisition into the window buffer and FFT; from the FD
// buffer on, channel estimation, prep, detection, tracking and decoding work
// per packet tag, and packet control closes every packet with one record in
// the output buffer. Units talk over interfaces, the ports here are flat.
module dvr_rx
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int NUM_STREAMS = 4
) (
    input logic clk,
    input logic rst_n,

    // Transceiver
    input  logic [NUM_CHAINS-1:0]                      adc_valid,
    input  logic [NUM_CHAINS-1:0][SAMPLE_W-1:0]        adc_i,
    input  logic [NUM_CHAINS-1:0][SAMPLE_W-1:0]        adc_q,
    output logic [GAIN_W-1:0]                          rf_gain,

    // APB4 completer
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [3:0]  pstrb,
    input  logic [2:0]  pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // AXI4-Stream manager
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [31:0] m_axis_tdata,
    output logic [3:0]  m_axis_tkeep,
    output logic        m_axis_tuser,
    output logic        m_axis_tlast,

    output logic irq
);

  localparam int NUM_PIPES = NUM_CHAINS / 2;
  localparam int CORR_W = 32;

  initial begin
    if (NUM_CHAINS < 2 || NUM_CHAINS > MAX_CHAINS || NUM_CHAINS % 2 != 0)
      $fatal(1, "NUM_CHAINS must be 2 or 4");
    if (NUM_STREAMS < 1 || NUM_STREAMS > NUM_CHAINS) $fatal(1, "NUM_STREAMS out of range");
  end

  // Interfaces between units
  dvr_stat_if stat ();
  dvr_pkt_if pkt ();
  dvr_raw_if #(.NUM_CHAINS(NUM_CHAINS)) raw ();
  dvr_sample_if #(.NUM_CHAINS(NUM_CHAINS)) rotated ();
  dvr_event_if boundary ();
  dvr_event_if slip_request ();
  dvr_event_if win_overrun ();
  dvr_event_if data_window ();
  dvr_burst_if bursts[NUM_PIPES] ();
  dvr_bin_if spectrum[NUM_PIPES] ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) chest_rd ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) track_rd ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) det_rd ();
  dvr_event_if slot_done ();
  dvr_event_if fd_overrun ();
  dvr_chmat_if #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) chmat ();
  dvr_chmat_if #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) pilot_chan ();
  dvr_coef_if #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) coef ();
  dvr_soft_if soft_symbols ();
  dvr_llr_if llr ();
  dvr_llr_if stream_llr[NUM_STREAMS] ();
  dvr_trellis_if trellis[NUM_STREAMS] ();
  dvr_bits_if decoded[NUM_STREAMS] ();
  dvr_bits_if header_bits ();
  dvr_bits_if payload_bits[NUM_STREAMS] ();
  dvr_event_if hdr_result ();
  dvr_word_if words ();
  dvr_event_if pay_done ();
  dvr_event_if written ();

  // Register block
  cfg_t cfg;
  cfg_t snapshot;
  logic restart;

  dvr_regs #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_regs (
      .clk     (clk),
      .rst_n   (rst_n),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .stat    (stat),
      .cfg     (cfg),
      .snapshot(snapshot),
      .restart (restart),
      .irq     (irq)
  );

  // A mode or chain-mask change restarts the front end, which drops the sets
  // in flight on its raw and derotated paths, and the two paths do not hold
  // the same number. The set counts of detection, acquisition and the window
  // buffer are therefore restarted with it, as when the receiver is disabled.
  logic restart_before;
  logic count_restart;
  cfg_t cfg_search;

  always_ff @(posedge clk) begin
    if (!rst_n) restart_before <= 1'b0;
    else restart_before <= restart;
  end

  assign count_restart = !cfg.enable || restart || restart_before;

  always_comb begin
    cfg_search = cfg;
    cfg_search.enable = !count_restart;
  end

  // Front end
  logic                     det_valid;
  logic signed [FREQ_W-1:0] acq_freq;
  logic signed [FREQ_W-1:0] track_freq;
  logic signed [FREQ_W-1:0] nco_freq;
  logic                     fine_valid;
  logic signed [FREQ_W-1:0] fine_step;
  logic signed [FREQ_W-1:0] acq_fine;
  logic signed [FREQ_W-1:0] acq_jump;
  logic                     nco_jump_valid;
  logic signed [FREQ_W-1:0] nco_jump;
  logic                     slip_valid;
  logic                     slip_insert;
  logic                     slip_ack;
  logic [NUM_CHAINS-1:0]    sat_inc;
  logic                     drop_inc;

  // DC estimates are held while a packet is on air or in its tail, and for the
  // transceiver's settling time after every gain change and after the packet, so
  // that neither a gain step nor the packet enters them. The hold ends early
  // once the air is quiet. Every detection rewinds them to their older snapshot.
  // They learn at whatever gain the search holds, and every gain change makes
  // them learn afresh, because an estimate's noise scales with the signal at the
  // gain it was learned at. Kept across a step down, it would stand far above
  // the signal and the detector would take it for a plateau. The end of the hold
  // after a rewind makes them learn afresh too, however the packet ended,
  // because the snapshot may hold a signal that nobody followed, an interferer
  // or the short training that a fast start ran over. The detector restarts
  // with that relearn, and in narrow mode again when its settling hold ends,
  // because the half-band filter spreads the held sets, which still carry the
  // discarded estimate, about 10 raw sets past the detector's own 16 settling
  // sets. A tail with no rewind owed holds only settled estimates. That is the
  // search's tail of an unknown packet, so a relearn that a disable or a
  // restart of the search brings on in a packet learns from the first sets
  // after it, with detection armed. It is also a tail whose hold quiet air has
  // already ended. The air there stops being quiet while the detector refills
  // after a gain change, and a hold then would keep a mean of a few sets of the
  // relearn in the raw stream for the rest of the tail.
  localparam int SETTLE_W = $clog2(SETTLE_SAMPLES + 1);

  logic [GAIN_W-1:0]   gain_before;
  logic                packet_busy;
  logic                dc_busy;
  logic [1:0]          busy_before;
  logic                hold_end;
  logic                hold_relearn;
  logic                relearn_settle;
  logic                settle_end;
  logic                dc_restart;
  logic                rewound;
  logic                air_left;
  logic                air_quiet;
  logic                tail_active;
  logic                lost_det;
  logic                gain_change;
  logic                settle_start;
  logic [SETTLE_W-1:0] dc_settle;
  logic                dc_rewind;
  logic                dc_relearn;
  logic                dc_raise;
  logic                dc_hold;
  logic                dc_loose;

  // A close drops the packet from the air a cycle before its tail starts, so
  // a hold ends only after two cycles without one
  assign packet_busy = stat.on_air || tail_active;
  assign dc_busy = packet_busy && !air_quiet;
  assign hold_end = busy_before[1] && !busy_before[0] && !dc_busy;
  assign gain_change = rf_gain != gain_before;
  assign settle_start = gain_change || hold_end && !packet_busy;
  assign dc_rewind = det_valid || lost_det;
  assign hold_relearn = hold_end && rewound;
  assign dc_relearn = gain_change || hold_relearn;
  assign settle_end = raw.valid && dc_settle == SETTLE_W'(1);
  assign dc_restart = hold_relearn || relearn_settle && settle_end;
  assign dc_raise = rf_gain > gain_before;
  assign dc_hold = dc_busy || busy_before[0] || dc_relearn || settle_start || dc_settle != '0;

  // A hold by a tail alone, with no rewind owed, is loose
  assign dc_loose = tail_active && !stat.on_air && !rewound && !dc_relearn && !settle_start &&
      dc_settle == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_before <= GAIN_RESET;
      busy_before <= '0;
      rewound <= 1'b0;
      relearn_settle <= 1'b0;
      dc_settle <= '0;
    end else begin
      gain_before <= rf_gain;
      busy_before <= {busy_before[0], dc_busy};
      if (dc_rewind) rewound <= 1'b1;
      else if (hold_end) rewound <= 1'b0;
      if (hold_relearn) relearn_settle <= cfg.enable && cfg.narrow && !packet_busy;
      else if (settle_end) relearn_settle <= 1'b0;
      if (settle_start) dc_settle <= SETTLE_W'(SETTLE_SAMPLES);
      else if (raw.valid && dc_settle != '0) dc_settle <= dc_settle - 1'b1;
    end
  end

  // The NCO runs at the acquisition estimate plus the tracking loop's residual,
  // and its phase jump comes with the fine correction
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nco_freq <= '0;
      nco_jump_valid <= 1'b0;
    end else begin
      nco_freq <= acq_freq + track_freq;
      nco_jump_valid <= fine_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fine_valid) nco_jump <= acq_jump;
  end

  // The fine correction of the packet, for the tracker's first header symbol
  always_ff @(posedge clk) begin
    if (!rst_n || det_valid) acq_fine <= '0;
    else if (fine_valid) acq_fine <= fine_step;
  end

  dvr_fe #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_fe (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_enable    (cfg.enable),
      .cfg_narrow    (cfg.narrow),
      .cfg_chain_mask(cfg.chain_mask[NUM_CHAINS-1:0]),
      .adc_valid     (adc_valid),
      .adc_i         (adc_i),
      .adc_q         (adc_q),
      .dc_hold       (dc_hold),
      .dc_loose      (dc_loose),
      .dc_rewind     (dc_rewind),
      .dc_relearn    (dc_relearn),
      .dc_raise      (dc_raise),
      .nco_freq      (nco_freq),
      .nco_jump_valid(nco_jump_valid),
      .nco_jump      (nco_jump),
      .nco_reset     (det_valid),
      .slip_valid    (slip_valid),
      .slip_insert   (slip_insert),
      .slip_ack      (slip_ack),
      .raw_out       (raw),
      .rot_out       (rotated),
      .sat_inc       (sat_inc),
      .drop_inc      (drop_inc)
  );

  // AGC and packet detection
  logic                              room;
  logic                              air_done;
  logic                              acq_timeout;
  logic        [              31:0]  det_index;
  logic                              det_preempt;
  logic        [        GAIN_W-1:0]  det_gain;
  logic        [MAX_CHAINS-1:0][7:0] det_rssi;
  logic                              coarse_valid;
  logic        [              31:0]  coarse_index;
  logic signed [        CORR_W-1:0]  coarse_corr_re;
  logic signed [        CORR_W-1:0]  coarse_corr_im;
  logic signed [        CORR_W-1:0]  early_corr_re;
  logic signed [        CORR_W-1:0]  early_corr_im;
  logic                              long_plateau;
  logic                              signal_loss;
  logic                              loss_pending;
  logic                              boundary_valid;

  dvr_agc_det #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_agc_det (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg_search),
      .raw_in        (raw),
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
      .early_corr_re (early_corr_re),
      .early_corr_im (early_corr_im),
      .lost_det      (lost_det),
      .long_plateau  (long_plateau),
      .signal_loss   (signal_loss),
      .loss_pending  (loss_pending),
      .tail_active   (tail_active),
      .air_quiet     (air_quiet)
  );

  // Slips repeat or drop derotated sets but never raw ones, so the sync unit's
  // count of derotated sets runs ahead of the detector's raw count by the
  // inserts less the drops since enable. The detector's indices are moved
  // by that difference before acquisition compares them with its own count.
  logic signed [31:0] slip_offset;
  logic        [31:0] det_index_rot;
  logic        [31:0] coarse_index_rot;

  always_ff @(posedge clk) begin
    if (!rst_n || count_restart) slip_offset <= '0;
    else if (slip_ack) slip_offset <= slip_insert ? slip_offset + 1'b1 : slip_offset - 1'b1;
  end

  assign det_index_rot = det_index + slip_offset;
  assign coarse_index_rot = coarse_index + slip_offset;

  // Timing and frequency acquisition
  logic        acq_abort;
  logic        nco_update;
  logic [31:0] boundary_index;

  dvr_sync #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_sync (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg_search),
      .rot_in        (rotated),
      .det_valid     (det_valid),
      .det_index     (det_index_rot),
      .early_corr_re (early_corr_re),
      .early_corr_im (early_corr_im),
      .coarse_valid  (coarse_valid),
      .coarse_index  (coarse_index_rot),
      .coarse_corr_re(coarse_corr_re),
      .coarse_corr_im(coarse_corr_im),
      .acq_abort     (acq_abort),
      .nco_freq      (acq_freq),
      .nco_update    (nco_update),
      .fine_valid    (fine_valid),
      .nco_fine      (fine_step),
      .nco_jump      (acq_jump),
      .boundary_valid(boundary_valid),
      .boundary_index(boundary_index),
      .acq_timeout   (acq_timeout)
  );

  // Window buffer and FFT pipelines
  logic                 fd_slot_free;
  logic [NUM_PIPES-1:0] fft_overflow;

  dvr_fft_win #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_fft_win (
      .clk         (clk),
      .rst_n       (rst_n),
      .index_clear (count_restart),
      .samples     (rotated),
      .boundary    (boundary),
      .pkt         (pkt),
      .slip_request(slip_request),
      .slip_valid  (slip_valid),
      .slip_insert (slip_insert),
      .slip_ack    (slip_ack),
      .fd_slot_free(fd_slot_free),
      .overrun     (win_overrun),
      .data_window (data_window),
      .bursts      (bursts)
  );

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_fft
    /* verilator lint_off UNUSEDSIGNAL */  // the per-burst count is for the unit bench
    logic [BIN_IDX_W:0] overflow_count;
    /* verilator lint_on UNUSEDSIGNAL */

    dvr_fft u_fft (
        .clk           (clk),
        .rst_n         (rst_n),
        .samples       (bursts[p]),
        .spectrum      (spectrum[p]),
        .overflow_event(fft_overflow[p]),
        .overflow_count(overflow_count)
    );
  end

  // Frequency-domain buffer
  /* verilator lint_off PINCONNECTEMPTY */  // slot table views are for the bound checker
  dvr_fdbuf #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_fdbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .chain_mask    (snapshot.chain_mask[NUM_CHAINS-1:0]),
      .spectrum      (spectrum),
      .chest_rd      (chest_rd),
      .track_rd      (track_rd),
      .det_rd        (det_rd),
      .pkt           (pkt),
      .boundary      (boundary),
      .done          (slot_done),
      .overrun       (fd_overrun),
      .slot_full     (),
      .slot_desc     (),
      .free_count    (),
      .slot_available(fd_slot_free)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Channel estimation
  logic                                    pilot_valid;
  logic        [                      1:0] pilot_index;
  logic        [                TAG_W-1:0] pilot_tag;
  logic                                    pilot_legacy;
  logic        [             STREAM_W-1:0] pilot_nss_m1;
  chan_t       [NUM_STREAMS-1:0][NUM_CHAINS-1:0] pilot_data;

  /* verilator lint_off PINCONNECTEMPTY */  // the SNR and kernel choice are for the unit bench
  dvr_chest #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_chest (
      .clk          (clk),
      .rst_n        (rst_n),
      .chain_mask   (snapshot.chain_mask[NUM_CHAINS-1:0]),
      .smooth_snr   (snapshot.smooth_snr),
      .fd_done      (slot_done),
      .pkt          (pkt),
      .fd           (chest_rd),
      .chmat        (chmat),
      .pilot_valid  (pilot_valid),
      .pilot_index  (pilot_index),
      .pilot_tag    (pilot_tag),
      .pilot_legacy (pilot_legacy),
      .pilot_nss_m1 (pilot_nss_m1),
      .pilot_data   (pilot_data),
      .snr_valid    (),
      .snr_tag      (),
      .snr_db       (),
      .smooth_kernel()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Pilot channels for the tracker, which is always ready
  assign pilot_chan.valid = pilot_valid;
  assign pilot_chan.data = pilot_data;
  assign pilot_chan.subcarrier = SC_IDX_W'(pilot_index);
  assign pilot_chan.pilot = 1'b1;
  assign pilot_chan.last = pilot_index == 2'd3;
  assign pilot_chan.tag = pilot_tag;
  assign pilot_chan.nss_m1 = pilot_nss_m1;
  assign pilot_chan.beamformed = 1'b0;
  assign pilot_chan.noise_var = '0;
  assign pilot_chan.legacy = pilot_legacy;

  // Detector preprocessing and coefficient store
  dvr_mimo_prep #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_mimo_prep (
      .clk  (clk),
      .rst_n(rst_n),
      .chmat(chmat),
      .coef (coef)
  );

  dvr_coef_store #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_coef_store (
      .clk  (clk),
      .rst_n(rst_n),
      .coef (coef)
  );

  // Pilot tracking
  logic                     corr_valid;
  logic        [ TAG_W-1:0] corr_tag;
  sym_kind_e                corr_kind;
  logic        [ SYM_W-1:0] corr_index;
  logic        [PHASE_W-1:0] corr_phase;
  logic        [PHASE_W-1:0] corr_ramp;
  logic                     figure_valid;
  logic        [ TAG_W-1:0] figure_tag;
  logic signed [FREQ_W-1:0] figure_cfo;
  logic signed [      15:0] figure_sco;
  logic signed [SLIP_W-1:0] figure_slips;

  dvr_track #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_done     (slot_done),
      .fd_rd         (track_rd),
      .pilot_chan    (pilot_chan),
      .pkt           (pkt),
      .nco_clear     (det_valid),
      .figure_hold   (loss_pending),
      .acq_fine      (acq_fine),
      .corr_valid    (corr_valid),
      .corr_tag      (corr_tag),
      .corr_kind     (corr_kind),
      .corr_index    (corr_index),
      .corr_phase    (corr_phase),
      .corr_ramp     (corr_ramp),
      .slip_request  (slip_request),
      .nco_correction(track_freq),
      .figure_valid  (figure_valid),
      .figure_tag    (figure_tag),
      .figure_cfo    (figure_cfo),
      .figure_sco    (figure_sco),
      .figure_slips  (figure_slips)
  );

  // Detector
  logic                                sinr_valid;
  logic [NUM_STREAMS-1:0][SINR_W-1:0] sinr_mean;
  logic [TAG_W-1:0]                    sinr_tag;

  dvr_mimo_det #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_mimo_det (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_done      (slot_done),
      .fd_rd          (det_rd),
      .pkt            (pkt),
      .corr_valid     (corr_valid),
      .corr_tag       (corr_tag),
      .corr_kind      (corr_kind),
      .corr_index     (corr_index),
      .corr_phase     (corr_phase),
      .corr_ramp      (corr_ramp),
      .coef           (coef),
      .soft_out       (soft_symbols),
      .sinr_mean_valid(sinr_valid),
      .sinr_mean      (sinr_mean),
      .sinr_mean_tag  (sinr_tag)
  );

  // Demapper and per-stream decoders
  dvr_demap u_demap (
      .clk    (clk),
      .rst_n  (rst_n),
      .pkt    (pkt),
      .soft_in(soft_symbols),
      .llr_out(llr)
  );

  dvr_llr_split #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_llr_split (
      .llr_in (llr),
      .llr_out(stream_llr)
  );

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    dvr_deint u_deint (
        .clk    (clk),
        .rst_n  (rst_n),
        .pkt    (pkt),
        .llr    (stream_llr[s]),
        .trellis(trellis[s])
    );

    dvr_viterbi u_viterbi (
        .clk    (clk),
        .rst_n  (rst_n),
        .trellis(trellis[s]),
        .bits   (decoded[s])
    );
  end

  // Stream 0 carries the header first
  logic             reserve_valid;
  logic [TAG_W-1:0] reserve_tag;

  dvr_hdr_route u_hdr_route (
      .clk          (clk),
      .rst_n        (rst_n),
      .reserve_valid(reserve_valid),
      .reserve_tag  (reserve_tag),
      .flush_valid  (pkt.flush_valid),
      .flush_tag    (pkt.flush_tag),
      .bits_in      (decoded[0]),
      .header       (header_bits),
      .payload      (payload_bits[0])
  );

  for (genvar s = 1; s < NUM_STREAMS; s++) begin : g_payload_bits
    assign payload_bits[s].valid = decoded[s].valid;
    assign payload_bits[s].data = decoded[s].data;
    assign payload_bits[s].last = decoded[s].last;
    assign payload_bits[s].tag = decoded[s].tag;
    assign decoded[s].ready = payload_bits[s].ready;
  end

  // Header check
  logic [SYM_W-1:0] hdr_num_sym;
  logic [      2:0] hdr_num_ltf;

  dvr_hdr #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_hdr (
      .clk       (clk),
      .rst_n     (rst_n),
      .bits_in   (header_bits),
      .pkt       (pkt),
      .chain_mask(snapshot.chain_mask),
      .result    (hdr_result),
      .num_sym   (hdr_num_sym),
      .num_ltf   (hdr_num_ltf)
  );

  // Payload
  dvr_payload #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_payload (
      .clk    (clk),
      .rst_n  (rst_n),
      .bits_in(payload_bits),
      .pkt    (pkt),
      .words  (words),
      .done   (pay_done)
  );

  // Packet control
  logic             space_ok;
  logic             record_valid;
  logic [TAG_W-1:0] record_tag;
  record_t          record;
  logic [     11:0] out_words;

  dvr_pkt_ctrl #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_pkt_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .snapshot      (snapshot),
      .restart       (restart),
      .det_valid     (det_valid),
      .det_preempt   (det_preempt),
      .det_gain      (det_gain),
      .det_rssi      (det_rssi),
      .lost_det      (lost_det),
      .long_plateau  (long_plateau),
      .signal_loss   (signal_loss),
      .room          (room),
      .air_done      (air_done),
      .air_left      (air_left),
      .acq_timeout   (acq_timeout),
      .nco_update    (nco_update),
      .nco_freq      (acq_freq),
      .boundary_valid(boundary_valid),
      .boundary_index(boundary_index),
      .acq_abort     (acq_abort),
      .boundary      (boundary),
      .hdr_result    (hdr_result),
      .hdr_num_sym   (hdr_num_sym),
      .hdr_num_ltf   (hdr_num_ltf),
      .data_window   (data_window),
      .win_overrun   (win_overrun),
      .fd_overrun    (fd_overrun),
      .figure_valid  (figure_valid),
      .figure_tag    (figure_tag),
      .figure_cfo    (figure_cfo),
      .figure_sco    (figure_sco),
      .figure_slips  (figure_slips),
      .sinr_valid    (sinr_valid),
      .sinr_tag      (sinr_tag),
      .sinr_mean     (sinr_mean),
      .pay_done      (pay_done),
      .pkt           (pkt),
      .reserve_valid (reserve_valid),
      .reserve_tag   (reserve_tag),
      .space_ok      (space_ok),
      .record_valid  (record_valid),
      .record_tag    (record_tag),
      .record        (record),
      .written       (written),
      .gain          (rf_gain),
      .out_words     (out_words),
      .drop_inc      (drop_inc),
      .sat_inc       (sat_inc),
      .fft_overflow  (fft_overflow),
      .stat          (stat)
  );

  // Output buffer and stream
  dvr_outbuf u_outbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .reserve_valid(reserve_valid),
      .reserve_tag  (reserve_tag),
      .space_ok     (space_ok),
      .words        (words),
      .record_valid (record_valid),
      .record_tag   (record_tag),
      .record       (record),
      .written      (written),
      .out_words    (out_words),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast)
  );

endmodule
