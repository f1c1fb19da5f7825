-f rtl/common/common.f
-f rtl/est/est.f
dv/sva/cpd_est_hold_chk.sv
dv/sva/cpd_est_hold_bind.sv
dv/est/tb_cpd_est_hold_class.sv
dv/est/tb_cpd_est_hold.sv
