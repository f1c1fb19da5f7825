# =============================================================================
# tapcell.tcl : standard-cell rows cut around the macros
# =============================================================================

# The rows stop at the macro halo. Rows inside the halo would carry supply
# rails, and their via stacks under each TopMetal1 stripe would close the pin
# channel between two macros to horizontal routing.
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
cut_rows -halo_width_x $halo_x -halo_width_y $halo_y
