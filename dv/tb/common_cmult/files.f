rtl/dvr_cmult.sv
dv/tb/common_cmult/tb_common_cmult.sv
