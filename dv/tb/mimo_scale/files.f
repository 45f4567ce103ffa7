rtl/dvr_pkg.sv
rtl/dvr_mimo_prep_pkg.sv
rtl/dvr_mimo_prep_scale.sv
dv/lib/dvr_tb_pkg.sv
dv/lib/dvr_watchdog.sv
dv/tb/mimo_scale/tb_mimo_scale.sv
