[tasks]
prove
cover
fault

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30
fault: mode bmc
fault: depth 16

[engines]
prove: smtbmc bitwuzla
fault: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --allow-toplevel-iface-ports --no-implicit-memories --blackboxed-module dvr_ram_2p dvr_pkg.sv dvr_bin_if.sv dvr_fdrd_if.sv dvr_pkt_if.sv dvr_event_if.sv dvr_ram_2p.sv dvr_fdbuf.sv dvr_fdbuf_formal.sv --top dvr_fdbuf_formal
cover: read_slang --allow-toplevel-iface-ports --no-implicit-memories --blackboxed-module dvr_ram_2p dvr_pkg.sv dvr_bin_if.sv dvr_fdrd_if.sv dvr_pkt_if.sv dvr_event_if.sv dvr_ram_2p.sv dvr_fdbuf.sv dvr_fdbuf_formal.sv --top dvr_fdbuf_formal -G BURST_BINS=4
fault: read_slang --allow-toplevel-iface-ports --no-implicit-memories --blackboxed-module dvr_ram_2p dvr_pkg.sv dvr_bin_if.sv dvr_fdrd_if.sv dvr_pkt_if.sv dvr_event_if.sv dvr_ram_2p.sv dvr_fdbuf.sv dvr_fdbuf_formal.sv --top dvr_fdbuf_formal -G BURST_BINS=4 -G STRENGTHEN=0
cutpoint -blackbox
prep -top dvr_fdbuf_formal

[files]
../../rtl/dvr_pkg.sv
../../rtl/dvr_bin_if.sv
../../rtl/dvr_fdrd_if.sv
../../rtl/dvr_pkt_if.sv
../../rtl/dvr_event_if.sv
../../rtl/dvr_ram_2p.sv
../../rtl/dvr_fdbuf.sv
dvr_fdbuf_formal.sv
