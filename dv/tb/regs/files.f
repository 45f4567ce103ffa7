rtl/dvr_pkg.sv
rtl/dvr_stat_if.sv
rtl/dvr_regs.sv
dv/lib/dvr_tb_pkg.sv
dv/lib/dvr_watchdog.sv
dv/chk/dvr_regs_chk.sv
dv/tb/regs/tb_regs.sv
