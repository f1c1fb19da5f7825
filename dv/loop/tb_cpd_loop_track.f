-f rtl/common/common.f
rtl/est/cpd_est_pkg.sv
rtl/est/cpd_est_sine_rom.sv
rtl/est/cpd_est_rotator.sv
-f rtl/loop/loop.f
dv/sva/cpd_dv_pkg.sv
dv/sva/cpd_loop_chk.sv
dv/sva/cpd_loop_bind.sv
dv/loop/tb_cpd_loop_track.sv
