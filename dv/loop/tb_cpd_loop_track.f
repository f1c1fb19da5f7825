-f rtl/common/common.f
-f rtl/loop/loop.f
dv/sva/cpd_loop_chk.sv
dv/sva/cpd_loop_bind.sv
dv/loop/tb_cpd_loop_track.sv
