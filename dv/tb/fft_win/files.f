rtl/dvr_pkg.sv
rtl/dvr_sample_if.sv
rtl/dvr_burst_if.sv
rtl/dvr_event_if.sv
rtl/dvr_pkt_if.sv
rtl/dvr_bin_if.sv
rtl/dvr_ram_2p.sv
rtl/dvr_fifo.sv
rtl/dvr_fft_twiddle_rom.sv
rtl/dvr_fft_butterfly.sv
rtl/dvr_fft_rotate_j.sv
rtl/dvr_fft_rotate_w8.sv
rtl/dvr_fft_twiddle.sv
rtl/dvr_fft_scale.sv
rtl/dvr_fft.sv
rtl/dvr_fft_win_level.sv
rtl/dvr_fft_win_reader.sv
rtl/dvr_fft_win_timer.sv
rtl/dvr_fft_win.sv
dv/chk/dvr_ram_2p_chk.sv
dv/chk/dvr_fifo_chk.sv
dv/chk/dvr_fft_chk.sv
dv/chk/dvr_fft_win_chk.sv
dv/lib/dvr_tb_pkg.sv
dv/lib/dvr_watchdog.sv
dv/tb/fft_win/tb_fft_win.sv
