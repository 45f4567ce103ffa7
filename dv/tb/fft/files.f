rtl/dvr_pkg.sv
rtl/dvr_burst_if.sv
rtl/dvr_bin_if.sv
rtl/dvr_fft_twiddle_rom.sv
rtl/dvr_fft_butterfly.sv
rtl/dvr_fft_rotate_j.sv
rtl/dvr_fft_rotate_w8.sv
rtl/dvr_fft_twiddle.sv
rtl/dvr_fft_scale.sv
rtl/dvr_fft.sv
dv/chk/dvr_fft_chk.sv
dv/tb/fft/tb_fft.sv
