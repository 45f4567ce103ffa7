[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --allow-toplevel-iface-ports dvr_pkg.sv dvr_tag_queue.sv dvr_tag_queue_formal.sv --top dvr_tag_queue_formal
prep -top dvr_tag_queue_formal

[files]
../../rtl/dvr_pkg.sv
../../rtl/dvr_tag_queue.sv
dvr_tag_queue_formal.sv
