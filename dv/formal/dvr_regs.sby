[tasks]
prove
cover
fault

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8
fault: mode bmc
fault: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --allow-toplevel-iface-ports dvr_pkg.sv dvr_stat_if.sv dvr_regs.sv dvr_regs_formal.sv --top dvr_regs_formal
prep -top dvr_regs_formal

[files]
../../rtl/dvr_pkg.sv
../../rtl/dvr_stat_if.sv
../../rtl/dvr_regs.sv
dvr_regs_formal.sv
