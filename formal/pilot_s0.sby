[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang cpd_pkg.sv cpd_class_if.sv cpd_s0_if.sv cpd_pilot_span.sv cpd_pilot_walk.sv cpd_pilot_formal.sv --top cpd_pilot_formal
prep -top cpd_pilot_formal

[files]
../rtl/common/cpd_pkg.sv
../rtl/common/cpd_class_if.sv
../rtl/common/cpd_s0_if.sv
../rtl/pilot/cpd_pilot_span.sv
../rtl/pilot/cpd_pilot_walk.sv
cpd_pilot_formal.sv
