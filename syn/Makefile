# =============================================================================
# Makefile : synthesis, timing and unit layouts of cpd_top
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

.PHONY: synth pnr clean

PNR_UNITS ?= est loop fe fft meas eq ts acq pilot regs fmt lock
PNR_HOME  := $(CPD_ROOT)/build/pnr
PNR_JOBS  ?= 3

# One flow run per unit, each in its own work directory
PNR_FLOW = $(MAKE) --no-print-directory -C $(PNR_HOME)/$(1) -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(CURDIR)/pnr.mk WORK_HOME=$(PNR_HOME)/$(1) PDK_ROOT=$(PDK_ROOT) \
           UNIT=$(1)
PNR_REPORT = $(PNR_HOME)/$(1)/reports/ihp-sg13g2/$(2)/base/pnr_check.txt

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

# -----------------------------------------------------------------------------
# Layout of every unit, then the check of each
# -----------------------------------------------------------------------------
# Every unit is laid out even when another fails, and the target fails when any
# layout is missing or misses routing, DRC or slack.
pnr:
	-$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS))
	@status=0; for unit in $(PNR_UNITS); do \
	  report=$$(ls $(PNR_HOME)/$$unit/reports/ihp-sg13g2/*/base/pnr_check.txt 2>/dev/null); \
	  if [[ -z $$report ]]; then \
	    echo "$$unit: no layout (see $(PNR_HOME)/$$unit/pnr.log)"; status=1; \
	  else \
	    echo "$$unit: $$(grep '^result' $$report)"; \
	    grep -q '^result *PASS$$' $$report || status=1; \
	  fi; \
	done; exit $$status

# A unit is laid out from a clean work directory, so no result of an earlier
# configuration is reused
pnr-%:
	@rm -rf $(PNR_HOME)/$*
	@mkdir -p $(PNR_HOME)/$*
	@echo "layout of $* in $(PNR_HOME)/$*"
	@date +%s > $(PNR_HOME)/$*/start_time
	@( $(call PNR_FLOW,$*) synth && \
	   $(call PNR_FLOW,$*) finish && \
	   $(call PNR_FLOW,$*) run RUN_SCRIPT=$(CURDIR)/pnr_check.tcl RUN_LOG_NAME_STEM=6_3_pnr_check \
	) > $(PNR_HOME)/$*/pnr.log 2>&1 || { tail -n 20 $(PNR_HOME)/$*/pnr.log; exit 1; }
	@echo "layout of $* done in $$(( $$(date +%s) - $$(cat $(PNR_HOME)/$*/start_time) )) s"

clean:
	rm -rf $(WORK_HOME) $(PNR_HOME)
