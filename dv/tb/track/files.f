rtl/dvr_pkg.sv
rtl/dvr_bin_if.sv
rtl/dvr_fdrd_if.sv
rtl/dvr_pkt_if.sv
rtl/dvr_event_if.sv
rtl/dvr_chmat_if.sv
rtl/dvr_ram_2p.sv
rtl/dvr_fdbuf.sv
rtl/dvr_tag_queue.sv
rtl/dvr_cmult.sv
rtl/dvr_cordic.sv
rtl/dvr_recip_rom.sv
rtl/dvr_recip.sv
rtl/dvr_track_pilots.sv
rtl/dvr_track_measure.sv
rtl/dvr_track.sv
dv/chk/dvr_ram_2p_chk.sv
dv/chk/dvr_fdbuf_chk.sv
dv/chk/dvr_tag_queue_chk.sv
dv/chk/dvr_track_chk.sv
dv/tb/track/tb_track.sv
