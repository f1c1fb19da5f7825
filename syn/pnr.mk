# =============================================================================
# pnr.mk : layout configuration of one unit of cpd_top
# =============================================================================

# Sources, frontend, macros and corners are those of the full-size synthesis
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# -----------------------------------------------------------------------------
# Unit
# -----------------------------------------------------------------------------
# UNIT is the instance name below cpd_top without its u_ prefix
UNIT_MODULE_regs  = cpd_regs
UNIT_MODULE_fe    = cpd_fe
UNIT_MODULE_ts    = cpd_ts
UNIT_MODULE_fft   = cpd_fft
UNIT_MODULE_pilot = cpd_pilot
UNIT_MODULE_acq   = cpd_acq
UNIT_MODULE_loop  = cpd_loop
UNIT_MODULE_est   = cpd_est
UNIT_MODULE_eq    = cpd_eq
UNIT_MODULE_meas  = cpd_meas
UNIT_MODULE_fmt   = cpd_fmt
UNIT_MODULE_lock  = cpd_meas_lock

ifeq ($(strip $(UNIT_MODULE_$(UNIT))),)
  $(error UNIT is not one of regs fe ts fft pilot acq loop est eq meas fmt lock)
endif

export DESIGN_NAME     = $(UNIT_MODULE_$(UNIT))
export DESIGN_NICKNAME = $(UNIT_MODULE_$(UNIT))

# Interface ports become flat ports named after their members, and the whole
# unit is flattened
export SYNTH_SLANG_ARGS   = --allow-toplevel-iface-ports
export SYNTH_HIERARCHICAL = 0

# Parameters that cpd_top sets on the instance
ifeq ($(UNIT),acq)
  export VERILOG_TOP_PARAMS = CPE_WAIT 64
endif

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# The core is sized from the synthesized area, which still holds the mapper's
# buffers, so the utilization after their removal is lower than set here.
export CORE_UTILIZATION = 45
export CORE_MARGIN      = 20
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 20 20
export PDN_TCL          = $(CPD_ROOT)/syn/pdn.tcl

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
export TNS_END_PERCENT   = 100
export SETUP_SLACK_MARGIN = 0.0
