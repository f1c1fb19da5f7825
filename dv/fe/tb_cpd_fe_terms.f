-f rtl/common/common.f
-f rtl/fe/fe.f
dv/sva/cpd_fe_chk.sv
dv/sva/cpd_fe_bind.sv
dv/sva/cpd_fe_dc_chk.sv
dv/sva/cpd_fe_dc_bind.sv
dv/sva/cpd_fe_dc_hold_chk.sv
dv/sva/cpd_fe_dc_hold_bind.sv
dv/fe/tb_cpd_fe_terms.sv
