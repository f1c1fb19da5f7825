-f rtl/common/common.f
-f rtl/ts/ts.f
dv/sva/cpd_ts_chk.sv
dv/sva/cpd_ts_bind.sv
dv/ts/tb_cpd_ts.sv
