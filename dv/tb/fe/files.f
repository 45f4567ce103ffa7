rtl/dvr_pkg.sv
rtl/dvr_sample_if.sv
rtl/dvr_raw_if.sv
rtl/dvr_fe_sine_rom.sv
rtl/dvr_fe_halfband_coef.sv
rtl/dvr_fe_strobe.sv
rtl/dvr_fe_dc.sv
rtl/dvr_fe_halfband.sv
rtl/dvr_fe_nco.sv
rtl/dvr_fe_rotate.sv
rtl/dvr_fe_slip.sv
rtl/dvr_fe.sv
dv/chk/dvr_fe_chk.sv
dv/lib/dvr_tb_pkg.sv
dv/lib/dvr_watchdog.sv
dv/tb/fe/tb_fe.sv
