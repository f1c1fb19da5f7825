-f rtl/common/common.f
-f rtl/eq/eq.f
dv/sva/cpd_eq_chk.sv
dv/sva/cpd_eq_bind.sv
dv/eq/tb_cpd_eq.sv
