-f rtl/common/common.f
-f rtl/est/est.f
dv/est/tb_cpd_est_hold_class.sv
dv/est/tb_cpd_est_hold.sv
