rtl/dvr_pkg.sv
rtl/dvr_pkt_if.sv
rtl/dvr_llr_if.sv
rtl/dvr_trellis_if.sv
rtl/dvr_ram_2p.sv
rtl/dvr_fifo.sv
rtl/dvr_deint_read.sv
rtl/dvr_deint.sv
dv/chk/dvr_deint_chk.sv
dv/tb/deint/tb_deint.sv
