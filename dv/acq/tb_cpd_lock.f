-f rtl/common/common.f
-f rtl/meas/meas.f
dv/sva/cpd_dv_pkg.sv
dv/sva/cpd_lock_chk.sv
dv/sva/cpd_lock_bind.sv
dv/acq/tb_cpd_lock.sv
