# iron-vector build targets. Each fails on any finding.
PYTHON ?= python3
JOBS   ?= $(shell nproc)
BUILD  ?= build

SIM_LIST   := rtl/iron_vector_sim.f
SYNTH_LIST := rtl/iron_vector.f
SV_FILES   := $(shell git ls-files '*.sv' '*.v' 2>/dev/null)

.PHONY: all lint lint-verilator lint-slang lint-format test elab clean synth mutants
.PHONY: coverage

all: lint test elab

lint: lint-verilator lint-slang lint-format

lint-verilator:
	verilator --lint-only -Wall rtl/lint_waivers.vlt -f $(SIM_LIST) --top-module iron_vector
	verilator --lint-only -Wall rtl/lint_waivers.vlt -f rtl/sram_edac_sim.f --top-module sram_edac

# slang: every warning is an error; no suppressions.
lint-slang:
	slang -Werror -f $(SIM_LIST) --top iron_vector
	slang -Werror -f rtl/sram_edac_sim.f --top sram_edac

lint-format:
	@fail=0; for f in $(SV_FILES); do \
	  verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "format: $$f"; fail=1; }; \
	done; test $$fail -eq 0 && echo "verible format check: $(words $(SV_FILES)) files clean"

# The top-level target tests append their measured figures to targets.txt;
# they are printed whether or not the run passed.
test:
	mkdir -p $(BUILD)
	rm -f $(BUILD)/targets.txt
	$(PYTHON) -m pytest -n $(JOBS) -p no:cacheprovider --junitxml=$(BUILD)/test-results.xml tests; \
	  status=$$?; echo "measured targets (make test):"; cat $(BUILD)/targets.txt 2>/dev/null || echo "none recorded"; \
	  exit $$status

# --- coverage -----------------------------------------------------------------
# The make test suite again, built with Verilator line and user coverage (the
# runner reads IV_COVERAGE_DIR); every run leaves a data file, which
# tests/coverage/report.py merges and judges against the verification plan:
# the engine's and sram_edac's line and branch gates, and the cover points.
COV_ROOT = $(abspath $(BUILD))/coverage

coverage:
	rm -rf $(COV_ROOT)/data $(COV_ROOT)/report
	mkdir -p $(COV_ROOT)
	IV_COVERAGE_DIR=$(COV_ROOT)/data IV_BUILD_ROOT=$(COV_ROOT)/sim \
	  $(PYTHON) -m pytest -n $(JOBS) -p no:cacheprovider --junitxml=$(COV_ROOT)/test-results.xml tests; \
	  status=$$?; $(PYTHON) tests/coverage/report.py $(COV_ROOT)/data $(COV_ROOT)/report; \
	  report=$$?; test $$status -eq 0 || echo "coverage: FAIL: the test run failed ($$status)"; \
	  test $$status -eq 0 && test $$report -eq 0
# --- end of coverage ----------------------------------------------------------

# --- formal -------------------------------------------------------------------
# SymbiYosys proofs, one per unit (tests/formal/<unit>/), run in parallel;
# one line per property: PASS (unbounded proof), FAIL or UNKNOWN (undecided,
# timed out or not run). Anything but all-PASS fails.
.PHONY: formal
formal:
	$(PYTHON) tests/formal/run_formal.py --build $(abspath $(BUILD))/formal --jobs $(JOBS)
# --- end of formal ------------------------------------------------------------

elab:
	mkdir -p $(BUILD)/elab
	$(PYTHON) flow/elab_check.py $(SYNTH_LIST) $(BUILD)/elab
	$(PYTHON) flow/elab_check.py rtl/sram_edac.f $(BUILD)/elab/sram_edac --top sram_edac

clean:
	rm -rf $(BUILD)

# Stock OpenROAD flow through synthesis and floorplan, outside the source
# tree (not part of CI: about half an hour), then the slack, flop and TMR
# summary. SYNTH_DIR must lie outside the repository.
SYNTH_DIR ?= /tmp/iron_vector_synth
FLOW_MAKE = $(MAKE) -C $(SYNTH_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk \
	WORK_HOME=$(SYNTH_DIR)

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYNTH_DIR)
	$(FLOW_MAKE) floorplan
	IV_SYNTH_REPORT=$(SYNTH_DIR)/iv_synth_report.txt $(FLOW_MAKE) run RUN_SCRIPT=$(CURDIR)/flow/synth_timing.tcl
	$(PYTHON) flow/synth_report.py $(SYNTH_DIR)/iv_synth_report.txt

# Mutation run: each row of the engine's table tests/mutants/mutants.tsv and
# of sram_edac's tests/mutants/sram_edac.tsv (deliberate test bugs) is planted
# in a copy of the tree under build/mutants/ and its test run there; fails on
# a survivor that is not waived, more than two waivers in a table, a row whose
# old text no longer matches, a build error or a time-out, in either table.
MUTANT_TABLES := tests/mutants/mutants.tsv tests/mutants/sram_edac.tsv

mutants:
	$(PYTHON) tests/mutants/run.py --table $(MUTANT_TABLES) --work $(abspath $(BUILD))/mutants \
	  --jobs $$(( $(JOBS) / 2 > 0 ? $(JOBS) / 2 : 1 ))

# --- sram_edac synthesis --------------------------------------------------------
# The stock flow's synthesis and floorplan of the sram_edac block alone, outside
# the source tree (a few minutes), then its slack, flop and TMR summary.
EDAC_SYNTH_DIR ?= /tmp/sram_edac_synth
EDAC_FLOW_MAKE = $(MAKE) -C $(EDAC_SYNTH_DIR) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/flow/sram_edac/config.mk WORK_HOME=$(EDAC_SYNTH_DIR)

.PHONY: synth-edac
synth-edac:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(EDAC_SYNTH_DIR)
	$(EDAC_FLOW_MAKE) floorplan
	IV_SYNTH_REPORT=$(EDAC_SYNTH_DIR)/sram_edac_synth_report.txt $(EDAC_FLOW_MAKE) run \
	  RUN_SCRIPT=$(CURDIR)/flow/synth_timing.tcl
	$(PYTHON) flow/synth_report.py $(EDAC_SYNTH_DIR)/sram_edac_synth_report.txt
# --- end of sram_edac synthesis -------------------------------------------------

# --- pnr and gatesim ------------------------------------------------------------
# Layout of one block by the stock flow through final routing and its reports,
# in a work folder outside the source tree (not part of CI: hours for the
# engine), then the stock flow's `run` step for the per-corner timing reports,
# the sign-off summary, and the gate-level checks on the routed netlist.
# BLOCK is iron_vector (default) or sram_edac; PNR_DIR must lie outside the
# repository.
BLOCK ?= iron_vector
PNR_CONFIG_iron_vector := flow/config.mk
PNR_CONFIG_sram_edac := flow/sram_edac/config.mk
PNR_CONFIG = $(PNR_CONFIG_$(BLOCK))
PNR_DIR ?= /tmp/$(BLOCK)_pnr
PNR_CORES ?= 3
PNR_FLOW = $(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) \
	WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES)

.PHONY: pnr gatesim
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -n "$(PNR_CONFIG)" || { echo "BLOCK must be iron_vector or sram_edac"; exit 1; }
	mkdir -p $(PNR_DIR)
	$(PNR_FLOW) finish
	IV_PNR_TIMING=$(PNR_DIR)/pnr_timing.rpt $(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/flow/pnr_timing.tcl
	$(PYTHON) flow/pnr_report.py $(PNR_DIR) $(BLOCK)
	$(MAKE) gatesim BLOCK=$(BLOCK) PNR_DIR=$(PNR_DIR)

# Icarus on the routed netlist with the PDK's cell models: the reset check
# from unknown state, then the block's top-level test through Wishbone.
gatesim:
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	$(PYTHON) flow/gatesim/run_gatesim.py --block $(BLOCK) \
	  --netlist $(PNR_DIR)/results/ihp-sg13g2/$(BLOCK)/base/6_final.v --build $(PNR_DIR)/gatesim
# --- end of pnr and gatesim -----------------------------------------------------
