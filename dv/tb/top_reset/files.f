-F rtl/dvr_files.f
dv/lib/dvr_tb_pkg.sv
dv/chk/dvr_rx_chk.sv
dv/chk/dvr_regs_chk.sv
dv/lib/dvr_xcvr_model.sv
dv/lib/dvr_axis_host.sv
dv/lib/dvr_apb_driver.sv
dv/lib/dvr_watchdog.sv
dv/lib/dvr_rx_harness.sv
dv/tb/top_reset/tb_top_reset.sv
