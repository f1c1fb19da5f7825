# =============================================================================
# tb_gate_est_rotator.ys : estimator rotator netlist through read_slang
# =============================================================================

read_slang rtl/common/cpd_pkg.sv rtl/est/cpd_est_pkg.sv rtl/est/cpd_est_sine_rom.sv \
  rtl/est/cpd_est_rotator.sv --top cpd_est_rotator

# The word-level netlist builds in seconds, where the gate-level one takes a
# minute to compile. The fault this test guards sits in the frontend.
synth -flatten -noalumacc -run :fine -top cpd_est_rotator
rename cpd_est_rotator cpd_est_rotator_gate
