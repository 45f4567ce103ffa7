rtl/dvr_recip_rom.sv
rtl/dvr_recip.sv
rtl/dvr_rsqrt_rom.sv
rtl/dvr_rsqrt.sv
dv/tb/common_recip/tb_common_recip.sv
