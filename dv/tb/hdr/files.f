rtl/dvr_pkg.sv
rtl/dvr_bits_if.sv
rtl/dvr_pkt_if.sv
rtl/dvr_event_if.sv
rtl/dvr_hdr.sv
dv/chk/dvr_hdr_chk.sv
dv/tb/hdr/tb_hdr.sv
