# =============================================================================
# tb_gate_top.ys : cpd_top netlist through read_slang
# =============================================================================

read_slang -f rtl/cpd.f --top cpd_top

# The netlist stays word-level, flat, with the RAM models kept as arrays,
# because a gate-level netlist of the whole block is too large to compile in
# the simulators. Bit-wise muxes are expanded, since write_verilog would leave
# them as cell instances.
synth -flatten -noalumacc -run :fine -top cpd_top
bwmuxmap
