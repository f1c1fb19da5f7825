# =============================================================================
# Makefile : lint, elaboration, tests, mutants and synthesis of Coping-Demod
# =============================================================================

TOP        := cpd_top
FLIST      := rtl/cpd.f
PYTHON     ?= python3
BUILD      := build
JOBS       ?= $(shell nproc)

.PHONY: ci all lint elab test docs model-test cases unit-test coverage mutants mutants-draw synth pnr gate formal help

all: lint elab test

# Everything CI runs. The tests are built with coverage, which coverage then reads
ci: lint elab test coverage mutants formal

help:
	@echo "targets: lint elab test coverage mutants mutants-draw formal synth pnr gate"

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on the shipped build
# -----------------------------------------------------------------------------
SRAM_MODELS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

# The synthesis build maps RAMs to the IHP macros, whose models stay in the PDK
lint:
	verilator --lint-only -Wall -Irtl/common rtl/lint_waivers.vlt -f $(FLIST) --top-module $(TOP)
	slang --quiet -f $(FLIST) --top $(TOP)
	test -d "$(SRAM_MODELS)"
	slang --quiet -DCPD_IHP_SRAM -f $(FLIST) rtl/common/cpd_ram_ihp.sv \
	  -v $(SRAM_MODELS)/RM_IHPSG13_1P_core_behavioral_bm_bist.v -y $(SRAM_MODELS) --libext .v \
	  --top $(TOP)

# -----------------------------------------------------------------------------
# Elaboration: no latch, combinational loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# -----------------------------------------------------------------------------
# Tests: model self-test, unit and top-level simulations
# -----------------------------------------------------------------------------
test: docs model-test cases unit-test

# Documents render without warnings
docs:
	$(PYTHON) -c "import sys, docutils.core as d; [d.publish_string(open(f).read(), source_path=f, writer_name='html', settings_overrides={'halt_level': 2, 'report_level': 2}) for f in sys.argv[1:]]" doc/interface.rst doc/design_review.rst doc/model.rst \
	  doc/formal.rst doc/coverage.rst

model-test:
	$(PYTHON) dv/model/selftest.py

# Top-level cases are written by the reference model on every run, never committed
cases:
	$(PYTHON) dv/model/gen_cases.py --jobs $(JOBS)

unit-test:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --coverage

# -----------------------------------------------------------------------------
# Coverage: lines and branches of rtl/ and the test-plan cover points
# -----------------------------------------------------------------------------
coverage:
	$(PYTHON) dv/coverage.py

# -----------------------------------------------------------------------------
# Mutants: committed table of one-line faults, each run on a copy
# -----------------------------------------------------------------------------
mutants: cases
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS)

mutants-draw:
	$(PYTHON) scripts/mutants.py draw

# -----------------------------------------------------------------------------
# Formal: SymbiYosys proofs of ordering, ownership and loss
# -----------------------------------------------------------------------------
formal:
	$(PYTHON) formal/run_formal.py

# -----------------------------------------------------------------------------
# Synthesis of the full-size design in the OpenROAD flow
# -----------------------------------------------------------------------------
synth:
	$(MAKE) -C syn synth

# -----------------------------------------------------------------------------
# Layout of every unit in the OpenROAD flow, with routing, DRC and slack checks
# -----------------------------------------------------------------------------
pnr:
	$(MAKE) -C syn pnr

# -----------------------------------------------------------------------------
# Gate-level sign-off: mapped and read_slang netlists of cpd_top against the RTL
# -----------------------------------------------------------------------------
GATE_CASE      := clean_gi64_qam4096
GATE_RTL       := $(BUILD)/tests/gate_rtl_clean_gi64
GATE_TOP       := $(BUILD)/tests/gate_top_clean_gi64
GATE_WORD      := $(BUILD)/sim/tb_cpd_top__dv_gate_tb_gate_top_f/netlist.v
GATE_NETLIST   ?= $(BUILD)/syn/results/ihp-sg13g2/cpd_top/base/1_2_yosys.v
GATE_CLOCKS    ?= 2000
STDCELL_MODELS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

# The RTL and the read_slang netlist run two-state in Verilator. Icarus replays
# the port trace of the RTL run from X on the read_slang netlist, and on the
# mapped netlist of make synth for GATE_CLOCKS clocks (0 replays the whole
# trace). Icarus notes every ifnone path of the cell models, which it skips
# anyway under -gno-specify.
gate:
	@test -s $(GATE_NETLIST) || { echo "no mapped netlist $(GATE_NETLIST), run make synth"; exit 1; }
	@mkdir -p $(BUILD)/gate
	$(PYTHON) dv/model/gen_cases.py --jobs $(JOBS) $(GATE_CASE)
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --lists dv/gate/signoff.list
	cmp $(GATE_RTL)/out_cells.txt $(GATE_TOP)/out_cells.txt
	@echo "beats equal: $$(wc -l < $(GATE_RTL)/out_cells.txt)"
	iverilog -g2012 -o $(BUILD)/gate/replay_word.vvp -s tb_gate_replay dv/gate/tb_gate_replay.sv \
	  $(GATE_WORD)
	vvp -n $(BUILD)/gate/replay_word.vvp +trace=$(GATE_RTL)/trace.txt | tee $(BUILD)/gate/replay_word.log
	grep -q "TEST PASS" $(BUILD)/gate/replay_word.log
	@rm -f $(BUILD)/gate/replay.vvp
	iverilog -g2012 -gno-specify -o $(BUILD)/gate/replay.vvp -s tb_gate_replay \
	  dv/gate/tb_gate_replay.sv $(GATE_NETLIST) \
	  $(STDCELL_MODELS)/sg13g2_stdcell.v $(STDCELL_MODELS)/sg13g2_udp.v \
	  -y $(SRAM_MODELS) -l $(SRAM_MODELS)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
	  > $(BUILD)/gate/iverilog.log 2>&1; status=$$?; \
	  grep -v 'sorry: ifnone with an edge-sensitive path' $(BUILD)/gate/iverilog.log; exit $$status
	@start=$$(date +%s); \
	  vvp -n $(BUILD)/gate/replay.vvp +trace=$(GATE_RTL)/trace.txt +clocks=$(GATE_CLOCKS) \
	    | tee $(BUILD)/gate/replay.log; \
	  echo "replay run time: $$(( $$(date +%s) - start )) s" | tee -a $(BUILD)/gate/replay.log
	grep -q "TEST PASS" $(BUILD)/gate/replay.log
