rtl/dvr_pkg.sv
rtl/dvr_trellis_if.sv
rtl/dvr_bits_if.sv
rtl/dvr_ram_2p.sv
rtl/dvr_fifo.sv
rtl/dvr_viterbi_acs.sv
rtl/dvr_viterbi_pm.sv
rtl/dvr_viterbi_survivor.sv
rtl/dvr_viterbi_best.sv
rtl/dvr_viterbi.sv
dv/chk/dvr_viterbi_chk.sv
dv/tb/viterbi/tb_viterbi.sv
