rtl/common/cpd_pkg.sv
rtl/est/cpd_est_pkg.sv
rtl/est/cpd_est_sine_rom.sv
rtl/est/cpd_est_rotator.sv
dv/gate/tb_gate_est_rotator.sv
