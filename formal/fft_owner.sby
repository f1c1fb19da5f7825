[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D CPD_FORMAL_RAM_FREE cpd_pkg.sv cpd_cfg_if.sv cpd_fftw_if.sv cpd_probe_if.sv cpd_release_if.sv cpd_cell_if.sv cpd_cir_if.sv cpd_ram_sp.sv cpd_fft_pkg.sv cpd_fft_twiddle_rom.sv cpd_fft_twiddle.sv cpd_fft_bfly.sv cpd_fft_agu.sv cpd_fft_drain.sv cpd_fft_buffer.sv cpd_fft_cir.sv cpd_fft.sv cpd_fft_formal.sv --top cpd_fft_formal
prep -top cpd_fft_formal

[files]
../rtl/common/cpd_pkg.sv
../rtl/common/cpd_cfg_if.sv
../rtl/common/cpd_fftw_if.sv
../rtl/common/cpd_probe_if.sv
../rtl/common/cpd_release_if.sv
../rtl/common/cpd_cell_if.sv
../rtl/common/cpd_cir_if.sv
cpd_ram_sp.sv
../rtl/fft/cpd_fft_pkg.sv
../rtl/fft/cpd_fft_twiddle_rom.sv
../rtl/fft/cpd_fft_twiddle.sv
../rtl/fft/cpd_fft_bfly.sv
../rtl/fft/cpd_fft_agu.sv
../rtl/fft/cpd_fft_drain.sv
../rtl/fft/cpd_fft_buffer.sv
../rtl/fft/cpd_fft_cir.sv
../rtl/fft/cpd_fft.sv
cpd_fft_formal.sv
