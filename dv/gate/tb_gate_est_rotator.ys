# =============================================================================
# tb_gate_est_rotator.ys : estimator rotator netlist through read_slang
# =============================================================================

read_slang rtl/common/cpd_pkg.sv rtl/est/cpd_est_pkg.sv rtl/est/cpd_est_sine_rom.sv \
  rtl/est/cpd_est_rotator.sv --top cpd_est_rotator

# The netlist stays word-level, which compiles in seconds against two minutes
# for gates. Selects and their extensions are settled in the frontend, before
# any mapping.
synth -flatten -noalumacc -run :fine -top cpd_est_rotator
rename cpd_est_rotator cpd_est_rotator_gate
