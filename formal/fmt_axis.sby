[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D CPD_FORMAL_RAM_MODEL cpd_pkg.sv cpd_cfg_if.sv cpd_eqc_if.sv cpd_ram_sp.sv cpd_fmt_axis.sv cpd_fmt.sv cpd_fmt_formal.sv --top cpd_fmt_formal
prep -top cpd_fmt_formal

[files]
../rtl/common/cpd_pkg.sv
../rtl/common/cpd_cfg_if.sv
../rtl/common/cpd_eqc_if.sv
cpd_ram_sp.sv
../rtl/fmt/cpd_fmt_axis.sv
../rtl/fmt/cpd_fmt.sv
cpd_fmt_formal.sv
