rtl/regs/cpd_regs_pkg.sv
rtl/regs/cpd_seq.sv
rtl/regs/cpd_regs_s0.sv
rtl/regs/cpd_regs.sv
