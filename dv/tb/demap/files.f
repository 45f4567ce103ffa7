rtl/dvr_pkg.sv
rtl/dvr_pkt_if.sv
rtl/dvr_soft_if.sv
rtl/dvr_llr_if.sv
rtl/dvr_demap.sv
dv/chk/dvr_demap_chk.sv
dv/tb/demap/tb_demap.sv
