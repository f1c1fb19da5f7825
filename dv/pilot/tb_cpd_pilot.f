-f rtl/common/common.f
-f rtl/pilot/pilot.f
dv/sva/cpd_pilot_chk.sv
dv/sva/cpd_pilot_bind.sv
dv/pilot/tb_cpd_pilot.sv
