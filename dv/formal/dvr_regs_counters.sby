[tasks]
prove

[options]
prove: mode prove
prove: depth 4

[engines]
smtbmc yices

[script]
read_slang --allow-toplevel-iface-ports dvr_pkg.sv dvr_stat_if.sv dvr_regs.sv dvr_regs_counters_formal.sv --top dvr_regs_counters_formal
prep -top dvr_regs_counters_formal

[files]
../../rtl/dvr_pkg.sv
../../rtl/dvr_stat_if.sv
../../rtl/dvr_regs.sv
dvr_regs_counters_formal.sv
