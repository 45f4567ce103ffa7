rtl/dvr_pkg.sv
dv/lib/dvr_tb_pkg.sv
dv/lib/dvr_axis_host.sv
dv/lib/dvr_watchdog.sv
dv/tb/host/tb_host.sv
