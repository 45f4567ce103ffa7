rtl/dvr_pkg.sv
rtl/dvr_cordic.sv
dv/tb/common_cordic/tb_common_cordic.sv
