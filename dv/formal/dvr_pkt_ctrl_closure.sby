[tasks]
prove
cover
fault

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 40
fault: mode bmc
fault: depth 20

[engines]
prove: smtbmc yices
fault: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang --allow-toplevel-iface-ports --no-implicit-memories --blackboxed-module dvr_ram_2p dvr_pkg.sv dvr_event_if.sv dvr_pkt_if.sv dvr_stat_if.sv dvr_word_if.sv dvr_ram_2p.sv dvr_fifo.sv dvr_pkt_ctrl_watchdog.sv dvr_pkt_ctrl_sinr.sv dvr_pkt_ctrl.sv dvr_outbuf_stream.sv dvr_outbuf.sv dvr_pkt_ctrl_formal.sv --top dvr_pkt_ctrl_formal -G CLOSURE=1
cover: read_slang --allow-toplevel-iface-ports --no-implicit-memories --blackboxed-module dvr_ram_2p dvr_pkg.sv dvr_event_if.sv dvr_pkt_if.sv dvr_stat_if.sv dvr_word_if.sv dvr_ram_2p.sv dvr_fifo.sv dvr_pkt_ctrl_watchdog.sv dvr_pkt_ctrl_sinr.sv dvr_pkt_ctrl.sv dvr_outbuf_stream.sv dvr_outbuf.sv dvr_pkt_ctrl_formal.sv --top dvr_pkt_ctrl_formal -G CLOSURE=1 -G ACQ_CYCLES=8
fault: read_slang --allow-toplevel-iface-ports --no-implicit-memories --blackboxed-module dvr_ram_2p dvr_pkg.sv dvr_event_if.sv dvr_pkt_if.sv dvr_stat_if.sv dvr_word_if.sv dvr_ram_2p.sv dvr_fifo.sv dvr_pkt_ctrl_watchdog.sv dvr_pkt_ctrl_sinr.sv dvr_pkt_ctrl.sv dvr_outbuf_stream.sv dvr_outbuf.sv dvr_pkt_ctrl_formal.sv --top dvr_pkt_ctrl_formal -G CLOSURE=1 -G ACQ_CYCLES=8 -G STRENGTHEN=0
cutpoint -blackbox
prep -top dvr_pkt_ctrl_formal

[files]
../../rtl/dvr_pkg.sv
../../rtl/dvr_event_if.sv
../../rtl/dvr_pkt_if.sv
../../rtl/dvr_stat_if.sv
../../rtl/dvr_word_if.sv
../../rtl/dvr_ram_2p.sv
../../rtl/dvr_fifo.sv
../../rtl/dvr_pkt_ctrl_watchdog.sv
../../rtl/dvr_pkt_ctrl_sinr.sv
../../rtl/dvr_pkt_ctrl.sv
../../rtl/dvr_outbuf_stream.sv
../../rtl/dvr_outbuf.sv
dvr_pkt_ctrl_formal.sv
