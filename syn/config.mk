# =============================================================================
# config.mk : OpenROAD flow configuration of cpd_top
# =============================================================================

CPD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export DESIGN_NAME     = cpd_top
export DESIGN_NICKNAME = cpd_top
export PLATFORM        = ihp-sg13g2

# Sources of rtl/cpd.f with nested file lists expanded, plus the macro tiling
# that only synthesis reads
CPD_FILES := $(shell cd $(CPD_ROOT) && awk ' \
  function walk(list,  line, word, count) { \
    while ((getline line < list) > 0) { \
      count = split(line, word); \
      if (count == 0 || word[1] ~ /^\/\//) continue; \
      if (word[1] == "-f") walk(word[2]); else print word[1]; \
    } \
    close(list); \
  } \
  BEGIN { walk("rtl/cpd.f") }')

export VERILOG_FILES   = $(addprefix $(CPD_ROOT)/,$(CPD_FILES) rtl/common/cpd_ram_ihp.sv)
export VERILOG_DEFINES = -D CPD_IHP_SRAM
export SDC_FILE        = $(CPD_ROOT)/syn/constraint.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# The size threshold is out of reach, so only the units that canonicalize.tcl
# marks keep their own module.
export SYNTH_HDL_FRONTEND      = slang
export SYNTH_ARGS              = -noabc
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
export SYNTH_CANONICALIZE_TCL  = $(CPD_ROOT)/syn/canonicalize.tcl

# -----------------------------------------------------------------------------
# SRAM macros
# -----------------------------------------------------------------------------
SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_1024x16_c2_bm_bist \
              RM_IHPSG13_1P_1024x32_c2_bm_bist \
              RM_IHPSG13_1P_1024x64_c2_bm_bist \
              RM_IHPSG13_1P_1024x8_c2_bm_bist \
              RM_IHPSG13_1P_2048x64_c2_bm_bist \
              RM_IHPSG13_1P_4096x16_c3_bm_bist

export ADDITIONAL_LEFS      = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS       = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2
