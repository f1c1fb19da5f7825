rtl/common/cpd_pkg.sv
dv/sva/cpd_dv_pkg.sv
dv/sva/cpd_axis_chk.sv
dv/sva/cpd_top_bind.sv
dv/tb/cpd_tb_env.c
dv/tb/cpd_tb_apb_master.sv
dv/tb/cpd_tb_sample_src.sv
dv/tb/cpd_tb_axis_sink.sv
dv/tb/cpd_tb_scoreboard.sv
dv/tb/tb_cpd_top.sv
