-F rtl/dvr_files.f
dv/lib/dvr_tb_pkg.sv
dv/chk/dvr_agc_det_chk.sv
dv/chk/dvr_chest_chk.sv
dv/chk/dvr_deint_chk.sv
dv/chk/dvr_demap_chk.sv
dv/chk/dvr_fdbuf_chk.sv
dv/chk/dvr_fe_chk.sv
dv/chk/dvr_fft_chk.sv
dv/chk/dvr_fft_win_chk.sv
dv/chk/dvr_fifo_chk.sv
dv/chk/dvr_hdr_chk.sv
dv/chk/dvr_mimo_det_chk.sv
dv/chk/dvr_mimo_prep_chk.sv
dv/chk/dvr_mimo_prep_qr_chk.sv
dv/chk/dvr_outbuf_chk.sv
dv/chk/dvr_payload_chk.sv
dv/chk/dvr_pkt_ctrl_chk.sv
dv/chk/dvr_ram_1p_chk.sv
dv/chk/dvr_ram_2p_chk.sv
dv/chk/dvr_regs_chk.sv
dv/chk/dvr_rx_chk.sv
dv/chk/dvr_rx_rows_chk.sv
dv/chk/dvr_sync_chk.sv
dv/chk/dvr_tag_queue_chk.sv
dv/chk/dvr_track_chk.sv
dv/chk/dvr_viterbi_chk.sv
dv/lib/dvr_xcvr_model.sv
dv/lib/dvr_axis_host.sv
dv/lib/dvr_apb_driver.sv
dv/lib/dvr_watchdog.sv
dv/lib/dvr_rx_harness.sv
dv/tb/top_targets/tb_top_targets.sv
