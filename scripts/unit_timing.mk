# =============================================================================
# unit_timing.mk : flow configuration of a standalone module
# =============================================================================

export DESIGN_NAME     = $(UNIT_TOP)
export DESIGN_NICKNAME = $(UNIT_TOP)
export PLATFORM        = ihp-sg13g2

CPD_FILES := $(shell cd $(UNIT_SOURCE) && awk ' \
  function walk(list,  line, word, count) { \
    while ((getline line < list) > 0) { \
      count = split(line, word); \
      if (count == 0 || word[1] ~ /^\/\//) continue; \
      if (word[1] == "-f") walk(word[2]); else print word[1]; \
    } \
    close(list); \
  } \
  BEGIN { walk("rtl/cpd.f") }')

export VERILOG_FILES   = $(addprefix $(UNIT_SOURCE)/,$(CPD_FILES) rtl/common/cpd_ram_ihp.sv)
export VERILOG_DEFINES = -D CPD_IHP_SRAM
export SDC_FILE        = $(UNIT_SDC)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# Interface ports of the module become flat ports named after their members.
export SYNTH_HDL_FRONTEND     = slang
export SYNTH_SLANG_ARGS       = --allow-toplevel-iface-ports
export SYNTH_ARGS             = -noabc
export SYNTH_HIERARCHICAL     = 0
export SYNTH_CANONICALIZE_TCL = $(UNIT_SOURCE)/syn/canonicalize.tcl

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
