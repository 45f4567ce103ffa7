rtl/dvr_pkg.sv
dv/lib/dvr_tb_pkg.sv
dv/lib/dvr_xcvr_model.sv
dv/lib/dvr_watchdog.sv
dv/tb/xcvr/tb_xcvr.sv
