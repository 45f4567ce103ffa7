rtl/dvr_pkg.sv
rtl/dvr_sample_if.sv
rtl/dvr_raw_if.sv
rtl/dvr_ram_2p.sv
rtl/dvr_agc_det_log2.sv
rtl/dvr_agc_det_corr.sv
rtl/dvr_agc_det.sv
dv/chk/dvr_agc_det_chk.sv
dv/lib/dvr_tb_pkg.sv
dv/lib/dvr_xcvr_model.sv
dv/lib/dvr_watchdog.sv
dv/tb/agc_det/tb_agc_det.sv
