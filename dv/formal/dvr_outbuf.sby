[tasks]
prove
cover
fault

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
fault: mode bmc
fault: depth 16

[engines]
prove: smtbmc yices
fault: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang --allow-toplevel-iface-ports --no-implicit-memories dvr_pkg.sv dvr_word_if.sv dvr_event_if.sv dvr_ram_2p.sv dvr_fifo.sv dvr_outbuf_stream.sv dvr_outbuf.sv dvr_outbuf_formal.sv --top dvr_outbuf_formal
cover: read_slang --allow-toplevel-iface-ports --no-implicit-memories dvr_pkg.sv dvr_word_if.sv dvr_event_if.sv dvr_ram_2p.sv dvr_fifo.sv dvr_outbuf_stream.sv dvr_outbuf.sv dvr_outbuf_formal.sv --top dvr_outbuf_formal
fault: read_slang --allow-toplevel-iface-ports --no-implicit-memories dvr_pkg.sv dvr_word_if.sv dvr_event_if.sv dvr_ram_2p.sv dvr_fifo.sv dvr_outbuf_stream.sv dvr_outbuf.sv dvr_outbuf_formal.sv --top dvr_outbuf_formal -G STRENGTHEN=0
prep -top dvr_outbuf_formal

[files]
../../rtl/dvr_pkg.sv
../../rtl/dvr_word_if.sv
../../rtl/dvr_event_if.sv
../../rtl/dvr_ram_2p.sv
../../rtl/dvr_fifo.sv
../../rtl/dvr_outbuf_stream.sv
../../rtl/dvr_outbuf.sv
dvr_outbuf_formal.sv
