rtl/dvr_pkg.sv
rtl/dvr_word_if.sv
rtl/dvr_event_if.sv
rtl/dvr_ram_2p.sv
rtl/dvr_fifo.sv
rtl/dvr_outbuf_stream.sv
rtl/dvr_outbuf.sv
dv/chk/dvr_ram_2p_chk.sv
dv/chk/dvr_fifo_chk.sv
dv/chk/dvr_outbuf_chk.sv
dv/lib/dvr_tb_pkg.sv
dv/lib/dvr_watchdog.sv
dv/tb/outbuf/tb_outbuf.sv
