rtl/dvr_pkg.sv
rtl/dvr_mimo_prep_pkg.sv
rtl/dvr_mimo_prep_plan_pkg.sv
rtl/dvr_chmat_if.sv
rtl/dvr_mimo_prep_link_if.sv
rtl/dvr_mimo_prep_qr_if.sv
rtl/dvr_coef_if.sv
rtl/dvr_soft_if.sv
rtl/dvr_pkt_if.sv
rtl/dvr_event_if.sv
rtl/dvr_bin_if.sv
rtl/dvr_fdrd_if.sv
rtl/dvr_ram_2p.sv
rtl/dvr_fifo.sv
rtl/dvr_tag_queue.sv
rtl/dvr_cmult.sv
rtl/dvr_recip_rom.sv
rtl/dvr_recip.sv
rtl/dvr_rsqrt_rom.sv
rtl/dvr_rsqrt.sv
rtl/dvr_mimo_prep_lane.sv
rtl/dvr_mimo_prep_scale.sv
rtl/dvr_mimo_prep_qr_step.sv
rtl/dvr_mimo_prep_qr_store.sv
rtl/dvr_mimo_prep_qr_lanes.sv
rtl/dvr_mimo_prep_qr_rows.sv
rtl/dvr_mimo_prep_qr.sv
rtl/dvr_mimo_prep_row.sv
rtl/dvr_mimo_prep.sv
rtl/dvr_coef_store.sv
rtl/dvr_fdbuf.sv
rtl/dvr_mimo_det_reader.sv
rtl/dvr_mimo_det_phasor.sv
rtl/dvr_mimo_det.sv
dv/chk/dvr_fifo_chk.sv
dv/chk/dvr_tag_queue_chk.sv
dv/chk/dvr_ram_2p_chk.sv
dv/chk/dvr_fdbuf_chk.sv
dv/chk/dvr_mimo_prep_chk.sv
dv/chk/dvr_mimo_prep_qr_chk.sv
dv/chk/dvr_mimo_det_chk.sv
dv/tb/mimo/tb_mimo.sv
