-f rtl/common/common.f
-f rtl/acq/acq.f
rtl/regs/cpd_regs_pkg.sv
dv/sva/cpd_acq_chk.sv
dv/sva/cpd_acq_bind.sv
dv/acq/tb_cpd_acq.sv
