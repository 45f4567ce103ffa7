rtl/dvr_pkg.sv
rtl/dvr_pkt_if.sv
rtl/dvr_event_if.sv
rtl/dvr_stat_if.sv
rtl/dvr_pkt_ctrl_sinr.sv
rtl/dvr_pkt_ctrl_watchdog.sv
rtl/dvr_pkt_ctrl.sv
dv/chk/dvr_pkt_ctrl_chk.sv
dv/tb/pkt_ctrl/tb_pkt_ctrl.sv
