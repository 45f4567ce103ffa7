[tasks]
prove
cover
fault

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 60
fault: mode bmc
fault: depth 12

[engines]
prove: smtbmc bitwuzla
fault: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --allow-toplevel-iface-ports dvr_pkg.sv dvr_pkt_if.sv dvr_llr_if.sv dvr_trellis_if.sv dvr_ram_2p.sv dvr_fifo.sv dvr_deint_read.sv dvr_deint.sv dvr_deint_formal.sv --top dvr_deint_formal
cover: read_slang --allow-toplevel-iface-ports dvr_pkg.sv dvr_pkt_if.sv dvr_llr_if.sv dvr_trellis_if.sv dvr_ram_2p.sv dvr_fifo.sv dvr_deint_read.sv dvr_deint.sv dvr_deint_formal.sv --top dvr_deint_formal
fault: read_slang --allow-toplevel-iface-ports dvr_pkg.sv dvr_pkt_if.sv dvr_llr_if.sv dvr_trellis_if.sv dvr_ram_2p.sv dvr_fifo.sv dvr_deint_read.sv dvr_deint.sv dvr_deint_formal.sv --top dvr_deint_formal -G STRENGTHEN=0
prep -top dvr_deint_formal

[files]
../../rtl/dvr_pkg.sv
../../rtl/dvr_pkt_if.sv
../../rtl/dvr_llr_if.sv
../../rtl/dvr_trellis_if.sv
../../rtl/dvr_ram_2p.sv
../../rtl/dvr_fifo.sv
../../rtl/dvr_deint_read.sv
../../rtl/dvr_deint.sv
dvr_deint_formal.sv
