-f rtl/cpd.f
dv/sva/cpd_dv_pkg.sv
dv/sva/cpd_apb_chk.sv
dv/sva/cpd_regs_chk.sv
dv/sva/cpd_regs_bind.sv
dv/sva/cpd_fe_chk.sv
dv/sva/cpd_fe_bind.sv
dv/sva/cpd_fe_dc_chk.sv
dv/sva/cpd_fe_dc_bind.sv
dv/sva/cpd_fe_dc_hold_chk.sv
dv/sva/cpd_fe_dc_hold_bind.sv
dv/sva/cpd_ts_chk.sv
dv/sva/cpd_ts_bind.sv
dv/sva/cpd_fft_chk.sv
dv/sva/cpd_fft_bind.sv
dv/sva/cpd_pilot_chk.sv
dv/sva/cpd_pilot_bind.sv
dv/sva/cpd_acq_chk.sv
dv/sva/cpd_acq_bind.sv
dv/sva/cpd_loop_chk.sv
dv/sva/cpd_loop_bind.sv
dv/sva/cpd_est_chk.sv
dv/sva/cpd_est_bind.sv
dv/sva/cpd_est_front_chk.sv
dv/sva/cpd_est_front_bind.sv
dv/sva/cpd_est_outlier_chk.sv
dv/sva/cpd_est_outlier_bind.sv
dv/sva/cpd_est_screen_chk.sv
dv/sva/cpd_est_screen_bind.sv
dv/sva/cpd_est_hold_chk.sv
dv/sva/cpd_est_hold_bind.sv
dv/sva/cpd_est_skid_chk.sv
dv/sva/cpd_est_skid_bind.sv
dv/sva/cpd_est_terms_chk.sv
dv/sva/cpd_est_terms_bind.sv
dv/sva/cpd_eq_chk.sv
dv/sva/cpd_eq_bind.sv
dv/sva/cpd_fmt_chk.sv
dv/sva/cpd_fmt_bind.sv
dv/sva/cpd_meas_chk.sv
dv/sva/cpd_meas_bind.sv
dv/sva/cpd_lock_chk.sv
dv/sva/cpd_lock_bind.sv
dv/sva/cpd_axis_chk.sv
dv/sva/cpd_top_bind.sv
dv/sva/cpd_plan_chk.sv
dv/sva/cpd_plan_bind.sv
dv/tb/cpd_tb_env.c
dv/tb/cpd_tb_apb_master.sv
dv/tb/cpd_tb_sample_src.sv
dv/tb/cpd_tb_axis_sink.sv
dv/tb/cpd_tb_scoreboard.sv
dv/tb/tb_cpd_top.sv
