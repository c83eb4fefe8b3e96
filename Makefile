# iron-vector build targets. Each fails on any finding.
PYTHON ?= python3
JOBS   ?= $(shell nproc)
BUILD  ?= build

SIM_LIST   := rtl/iron_vector_sim.f
SYNTH_LIST := rtl/iron_vector.f
SV_FILES   := $(shell git ls-files '*.sv' '*.v' 2>/dev/null)

.PHONY: all lint lint-verilator lint-slang lint-format test elab clean synth

all: lint test elab

lint: lint-verilator lint-slang lint-format

lint-verilator:
	verilator --lint-only -Wall rtl/lint_waivers.vlt -f $(SIM_LIST) --top-module iron_vector

# slang: every warning is an error; no suppressions.
lint-slang:
	slang -Werror -f $(SIM_LIST) --top iron_vector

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

elab:
	mkdir -p $(BUILD)/elab
	$(PYTHON) flow/elab_check.py $(SYNTH_LIST) $(BUILD)/elab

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
