rtl/fft/cpd_fft_pkg.sv
rtl/fft/cpd_fft_twiddle_rom.sv
rtl/fft/cpd_fft_twiddle.sv
rtl/fft/cpd_fft_bfly.sv
rtl/fft/cpd_fft_agu.sv
rtl/fft/cpd_fft_drain.sv
rtl/fft/cpd_fft_buffer.sv
rtl/fft/cpd_fft_cir.sv
rtl/fft/cpd_fft.sv
