rtl/dvr_pkg.sv
dv/lib/dvr_tb_pkg.sv
dv/lib/dvr_xcvr_model.sv
dv/lib/dvr_axis_host.sv
dv/lib/dvr_apb_driver.sv
dv/lib/dvr_watchdog.sv
dv/lib/dvr_rx_harness.sv
dv/tb/top_e2e/tb_top_e2e.sv
