rtl/dvr_ram_2p.sv
rtl/dvr_fifo.sv
dv/chk/dvr_ram_2p_chk.sv
dv/chk/dvr_fifo_chk.sv
dv/tb/common_fifo/tb_common_fifo.sv
