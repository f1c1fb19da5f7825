-f rtl/common/common.f
-f rtl/meas/meas.f
dv/sva/cpd_meas_chk.sv
dv/sva/cpd_meas_bind.sv
dv/meas/tb_cpd_meas.sv
