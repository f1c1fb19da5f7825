-f rtl/common/common.f
-f rtl/regs/regs.f
dv/sva/cpd_apb_chk.sv
dv/sva/cpd_regs_chk.sv
dv/sva/cpd_regs_bind.sv
dv/regs/tb_cpd_seq.sv
