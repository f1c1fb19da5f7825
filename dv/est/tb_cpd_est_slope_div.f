-f rtl/common/common.f
-f rtl/est/est.f
dv/est/tb_cpd_est_slope_div.sv
