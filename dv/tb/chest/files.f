rtl/dvr_pkg.sv
rtl/dvr_bin_if.sv
rtl/dvr_fdrd_if.sv
rtl/dvr_chmat_if.sv
rtl/dvr_pkt_if.sv
rtl/dvr_event_if.sv
rtl/dvr_ram_2p.sv
rtl/dvr_fifo.sv
rtl/dvr_agc_det_log2.sv
rtl/dvr_fdbuf.sv
rtl/dvr_chest_lanes.sv
rtl/dvr_chest_queue.sv
rtl/dvr_chest_noise.sv
rtl/dvr_chest_power.sv
rtl/dvr_chest_order.sv
rtl/dvr_chest_smooth.sv
rtl/dvr_chest.sv
dv/chk/dvr_ram_2p_chk.sv
dv/chk/dvr_fifo_chk.sv
dv/chk/dvr_fdbuf_chk.sv
dv/chk/dvr_chest_chk.sv
dv/tb/chest/tb_chest.sv
