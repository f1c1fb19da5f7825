# =============================================================================
# canonicalize.tcl : unit hierarchy and constant tables before synthesis
# =============================================================================

# -----------------------------------------------------------------------------
# Unit hierarchy
# -----------------------------------------------------------------------------
# Slang names every module after its instance path, so the units are the
# modules whose path is one level below cpd_top. Modules below a unit are
# flattened into it.
foreach module [split [tee -q -s result.string select -list-mod *] "\n"] {
  if {[regexp {^cpd_[a-z0-9_]+\$cpd_top\.u_[a-z0-9_]+$} [string trim $module]]} {
    setattr -mod -set keep_hierarchy 1 [string trim $module]
  }
}

# -----------------------------------------------------------------------------
# Constant tables
# -----------------------------------------------------------------------------
# The frontend turns every case-statement table into a read-only memory, and
# the flow rejects any memory over its size limit. Tables are mapped to logic
# here, so the limit still applies to every writable array.
memory_collect
memory_map -rom-only
