rtl/dvr_pkg.sv
rtl/dvr_tag_queue.sv
dv/chk/dvr_tag_queue_chk.sv
dv/tb/common_tag_queue/tb_common_tag_queue.sv
