-f rtl/common/common.f
-f rtl/acq/acq.f
dv/sva/cpd_acq_chk.sv
dv/sva/cpd_acq_bind.sv
dv/acq/tb_cpd_acq.sv
