dvr_pkg.sv
dvr_mimo_prep_pkg.sv
dvr_mimo_prep_plan_pkg.sv
dvr_sync_ltf_pkg.sv
dvr_sample_if.sv
dvr_raw_if.sv
dvr_burst_if.sv
dvr_bin_if.sv
dvr_fdrd_if.sv
dvr_chmat_if.sv
dvr_mimo_prep_link_if.sv
dvr_mimo_prep_qr_if.sv
dvr_coef_if.sv
dvr_soft_if.sv
dvr_llr_if.sv
dvr_trellis_if.sv
dvr_bits_if.sv
dvr_word_if.sv
dvr_pkt_if.sv
dvr_event_if.sv
dvr_stat_if.sv
dvr_ram_1p.sv
dvr_ram_2p.sv
dvr_fifo.sv
dvr_tag_queue.sv
dvr_agc_det_log2.sv
dvr_agc_det_corr.sv
dvr_agc_det.sv
dvr_sync_mf.sv
dvr_sync.sv
dvr_chest_lanes.sv
dvr_chest_queue.sv
dvr_chest_noise.sv
dvr_chest_power.sv
dvr_chest_order.sv
dvr_chest_smooth.sv
dvr_chest.sv
dvr_fdbuf.sv
dvr_track_pilots.sv
dvr_track_measure.sv
dvr_track.sv
dvr_outbuf_stream.sv
dvr_outbuf.sv
dvr_fft_win_level.sv
dvr_fft_win_reader.sv
dvr_fft_win_timer.sv
dvr_fft_win.sv
dvr_cmult.sv
dvr_fe_sine_rom.sv
dvr_fe_halfband_coef.sv
dvr_fe_strobe.sv
dvr_fe_dc.sv
dvr_fe_halfband.sv
dvr_fe_nco.sv
dvr_fe_rotate.sv
dvr_fe_slip.sv
dvr_fe.sv
dvr_cordic.sv
dvr_recip_rom.sv
dvr_recip.sv
dvr_rsqrt_rom.sv
dvr_rsqrt.sv
dvr_mimo_prep_lane.sv
dvr_mimo_prep_scale.sv
dvr_mimo_prep_qr_step.sv
dvr_mimo_prep_qr_store.sv
dvr_mimo_prep_qr_lanes.sv
dvr_mimo_prep_qr_rows.sv
dvr_mimo_prep_qr.sv
dvr_mimo_prep_row.sv
dvr_mimo_prep.sv
dvr_coef_store.sv
dvr_mimo_det_reader.sv
dvr_mimo_det_phasor.sv
dvr_mimo_det.sv
dvr_pkt_ctrl_watchdog.sv
dvr_pkt_ctrl_sinr.sv
dvr_pkt_ctrl.sv
dvr_regs.sv
dvr_llr_split.sv
dvr_hdr_route.sv
dvr_rx.sv
dvr_fft.sv
dvr_fft_butterfly.sv
dvr_fft_rotate_j.sv
dvr_fft_rotate_w8.sv
dvr_fft_scale.sv
dvr_fft_twiddle.sv
dvr_fft_twiddle_rom.sv
dvr_demap.sv
dvr_hdr.sv
dvr_payload.sv
dvr_viterbi_acs.sv
dvr_viterbi_pm.sv
dvr_viterbi_survivor.sv
dvr_viterbi_best.sv
dvr_viterbi.sv
dvr_deint_read.sv
dvr_deint.sv
