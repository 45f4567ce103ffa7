[tasks]
prove
cover
fault

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
fault: mode bmc
fault: depth 12

[engines]
smtbmc bitwuzla

[script]
prove: read_slang --allow-toplevel-iface-ports dvr_pkg.sv dvr_tag_queue.sv dvr_tag_queue_formal.sv --top dvr_tag_queue_formal
cover: read_slang --allow-toplevel-iface-ports dvr_pkg.sv dvr_tag_queue.sv dvr_tag_queue_formal.sv --top dvr_tag_queue_formal
fault: read_slang --allow-toplevel-iface-ports dvr_pkg.sv dvr_tag_queue.sv dvr_tag_queue_formal.sv --top dvr_tag_queue_formal -G STRENGTHEN=0
prep -top dvr_tag_queue_formal

[files]
../../rtl/dvr_pkg.sv
../../rtl/dvr_tag_queue.sv
dvr_tag_queue_formal.sv
