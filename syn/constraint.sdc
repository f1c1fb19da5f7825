# =============================================================================
# constraint.sdc : timing constraints of cpd_top and its units
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# 512/7 MHz, eight times the 64/7 MHz elementary rate
set clk_period 13.672
set clk_port   [get_ports clk]

create_clock -name clk -period $clk_period $clk_port

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The neighbours of the block are registered logic on the same clock. Each side
# of a port is given 30% of the period for its own clock-to-output or setup and
# wire, and the minimum delays are zero so that hold is checked against a
# neighbour placed right beside the port.
set io_max_fraction 0.30
set io_max_delay    [expr {$clk_period * $io_max_fraction}]
set io_min_delay    0.0

# Reset and the instance strap are timed as ordinary data inputs, because the
# reset tree is not buffered until placement.
set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $io_max_delay $data_inputs
set_input_delay  -clock clk -min $io_min_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $io_min_delay [all_outputs]

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load         0.006                         [all_outputs]
