-f rtl/common/common.f
-f rtl/est/est.f
dv/sva/cpd_est_chk.sv
dv/sva/cpd_est_bind.sv
dv/sva/cpd_est_front_chk.sv
dv/sva/cpd_est_front_bind.sv
dv/sva/cpd_est_skid_chk.sv
dv/sva/cpd_est_skid_bind.sv
dv/sva/cpd_est_terms_chk.sv
dv/sva/cpd_est_terms_bind.sv
dv/sva/cpd_est_outlier_chk.sv
dv/sva/cpd_est_outlier_bind.sv
dv/sva/cpd_est_screen_chk.sv
dv/sva/cpd_est_screen_bind.sv
dv/est/tb_cpd_est.sv
