[tasks]
prove
cover
fault

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 30
fault: mode bmc
fault: depth 20

[engines]
prove: smtbmc yices
fault: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang --allow-toplevel-iface-ports --no-implicit-memories --blackboxed-module dvr_ram_2p dvr_pkg.sv dvr_raw_if.sv dvr_ram_2p.sv dvr_agc_det_log2.sv dvr_agc_det_corr.sv dvr_agc_det.sv dvr_agc_det_formal.sv --top dvr_agc_det_formal
cover: read_slang --allow-toplevel-iface-ports --no-implicit-memories --blackboxed-module dvr_ram_2p dvr_pkg.sv dvr_raw_if.sv dvr_ram_2p.sv dvr_agc_det_log2.sv dvr_agc_det_corr.sv dvr_agc_det.sv dvr_agc_det_formal.sv --top dvr_agc_det_formal
fault: read_slang --allow-toplevel-iface-ports --no-implicit-memories --blackboxed-module dvr_ram_2p dvr_pkg.sv dvr_raw_if.sv dvr_ram_2p.sv dvr_agc_det_log2.sv dvr_agc_det_corr.sv dvr_agc_det.sv dvr_agc_det_formal.sv --top dvr_agc_det_formal -G STRENGTHEN=0
cutpoint -blackbox
cutpoint dvr_agc_det_formal/w:dut.corr.out_*
prep -top dvr_agc_det_formal

[files]
../../rtl/dvr_pkg.sv
../../rtl/dvr_raw_if.sv
../../rtl/dvr_ram_2p.sv
../../rtl/dvr_agc_det_log2.sv
../../rtl/dvr_agc_det_corr.sv
../../rtl/dvr_agc_det.sv
dvr_agc_det_formal.sv
