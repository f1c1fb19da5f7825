-f rtl/common/common.f
rtl/acq/cpd_acq_int.sv
dv/acq/tb_cpd_acq_int.sv
