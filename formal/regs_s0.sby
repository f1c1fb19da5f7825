[options]
mode prove

[engines]
abc pdr

[script]
read_slang cpd_pkg.sv cpd_s0_if.sv cpd_ram_sp.sv cpd_regs_pkg.sv cpd_regs_s0.sv cpd_regs_formal.sv --top cpd_regs_formal
prep -top cpd_regs_formal

[files]
../rtl/common/cpd_pkg.sv
../rtl/common/cpd_s0_if.sv
cpd_ram_sp.sv
../rtl/regs/cpd_regs_pkg.sv
../rtl/regs/cpd_regs_s0.sv
cpd_regs_formal.sv
