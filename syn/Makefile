# =============================================================================
# Makefile : synthesis and post-synthesis timing of cpd_top
# =============================================================================

CPD_ROOT  := $(abspath ..)
WORK_HOME := $(CPD_ROOT)/build/syn

SHELL       := /usr/bin/env bash
.SHELLFLAGS := -o pipefail -c

ifeq ($(strip $(FLOW_HOME)),)
  $(error FLOW_HOME is not set to the OpenROAD flow directory)
endif
ifeq ($(strip $(PDK_ROOT)),)
  $(error PDK_ROOT is not set)
endif

# The flow runs from the build directory, so nothing is written beside its own
# scripts. Variables given here on its command line reach its sub-makes.
ORFS = $(MAKE) --no-print-directory -C $(WORK_HOME) -f $(FLOW_HOME)/Makefile \
       DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(WORK_HOME) PDK_ROOT=$(PDK_ROOT)

REPORTS_DIR = $(WORK_HOME)/reports/ihp-sg13g2/cpd_top/base

.PHONY: synth clean

# -----------------------------------------------------------------------------
# Synthesis, then timing at the slow and fast corners
# -----------------------------------------------------------------------------
synth:
	@mkdir -p $(WORK_HOME)
	@date +%s > $(WORK_HOME)/start_time
	$(ORFS) clean_synth
	$(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(CURDIR)/timing.tcl RUN_LOG_NAME_STEM=1_3_timing
	@cat $(REPORTS_DIR)/synth_summary.txt
	@echo "Run time: $$(( $$(date +%s) - $$(cat $(WORK_HOME)/start_time) )) s"

clean:
	rm -rf $(WORK_HOME)
