# =============================================================================
# tb_gate_top.ys : cpd_top netlist through read_slang
# =============================================================================

read_slang -f rtl/cpd.f --top cpd_top

# Word-level netlist, flat, with RAM models kept as arrays. Mapping to gates
# would give a netlist too large to compile in the simulator.
synth -flatten -noalumacc -run :fine -top cpd_top
bwmuxmap
