-f rtl/common/common.f
-f rtl/fft/fft.f
dv/sva/cpd_fft_chk.sv
dv/sva/cpd_fft_bind.sv
dv/fft/tb_cpd_fft.sv
