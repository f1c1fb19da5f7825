# =============================================================================
# elab.ys : elaboration checks of the whole design
# =============================================================================

read_slang -f rtl/cpd.f --top cpd_top
hierarchy -check -top cpd_top
proc
flatten
opt_clean

# No latch, no combinational loop, no undriven or multiply driven net
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -noinit
