rtl/dvr_pkg.sv
rtl/dvr_bits_if.sv
rtl/dvr_pkt_if.sv
rtl/dvr_word_if.sv
rtl/dvr_event_if.sv
rtl/dvr_payload.sv
dv/chk/dvr_payload_chk.sv
dv/tb/payload/tb_payload.sv
