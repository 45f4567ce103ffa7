rtl/dvr_pkg.sv
dv/lib/dvr_tb_pkg.sv
rtl/dvr_bin_if.sv
rtl/dvr_fdrd_if.sv
rtl/dvr_pkt_if.sv
rtl/dvr_event_if.sv
rtl/dvr_ram_2p.sv
rtl/dvr_fdbuf.sv
dv/chk/dvr_ram_2p_chk.sv
dv/chk/dvr_fdbuf_chk.sv
dv/tb/fdbuf/tb_fdbuf.sv
