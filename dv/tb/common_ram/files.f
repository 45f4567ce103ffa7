rtl/dvr_ram_1p.sv
rtl/dvr_ram_2p.sv
dv/chk/dvr_ram_1p_chk.sv
dv/chk/dvr_ram_2p_chk.sv
dv/tb/common_ram/tb_common_ram.sv
