# Stettler-TM

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD := $(ROOT)/build

include $(ROOT)/tools/tools.mk

TOP := stm_top
TOP_LIST := rtl/stm_top.f

include $(ROOT)/syn/synth.mk
include $(ROOT)/syn/layout.mk
include $(ROOT)/syn/equiv.mk
LINT_WAIVERS := rtl/lint/verilator.vlt
MURPHI_DIR := dv/murphi
MURPHI_CFLAGS := -O2 -mcx16
MODEL_TIMEOUT := 300

.DEFAULT_GOAL := help
.PHONY: help lint lint-verilator lint-slang lint-units test coverage elab model mutants formal

help:
	@echo "Targets:"
	@echo "  lint     Verilator -Wall and slang on the shipped build"
	@echo "  test     every test of dv/tests.list in the simulator and in Verilator"
	@echo "  coverage line and branch coverage of the RTL over dv/tests.list in Verilator"
	@echo "  elab     design-rule read of the shipped build by synthesis"
	@echo "  model    the Murphi models of dv/murphi"
	@echo "  formal   the SymbiYosys proofs of dv/formal at small sizes"
	@echo "  mutants  the mutants of the units in dv/mutants/units_in_ci.txt and the proofs of equivalent ones"
	@echo "  synth    full-size synthesis and timing at the slow corner"
	@echo "  pnr      layout of every unit at the sizes of syn/layout/units.tsv, and its checks"
	@echo "  pnr-equiv  equivalence of each unit's routed netlist with its RTL (part of pnr)"
	@echo "  pnr-gate   a top-level test and a reset check of the full netlist (part of pnr)"

# Units built and tested alone until the top instantiates them, and the wheel
# at the three sizes of the scheduler levels
UNIT_BUILDS := stm_wheel:rtl/wheel.f stm_wheel_levels:syn/wheel_levels.f \
  stm_shaper:rtl/shaper.f

lint: lint-verilator lint-slang lint-units

lint-verilator:
	cd $(ROOT) && verilator --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) -f $(TOP_LIST)

lint-units:
	cd $(ROOT) && for build in $(UNIT_BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  echo "lint $$top"; \
	  verilator --lint-only -Wall --top-module $$top $(LINT_WAIVERS) -f rtl/common.f -f $$list || exit 1; \
	  slang --top $$top -f rtl/common.f -f $$list -Werror || exit 1; \
	done

# Fail on warnings too, because slang only warns on many real faults
lint-slang:
	cd $(ROOT) && slang --top $(TOP) -f $(TOP_LIST) -Werror

test:
	cd $(ROOT) && SIM_RUN=$(SIM_RUN) dv/run_tests.sh

# Report even when a test fails, then fail on either
coverage:
	cd $(ROOT) && COVERAGE=1 SIMULATORS=verilator dv/run_tests.sh; tests=$$?; \
	python3 dv/coverage/report.py --exclusions dv/coverage/exclusions.txt \
	  --cover-points doc/verification.rst --tests $(BUILD)/coverage/tests \
	  --uncovered $(BUILD)/coverage/uncovered.txt $(BUILD)/coverage/tests/*/*.dat \
	  | tee $(BUILD)/coverage/report.txt; report=$$?; \
	(( tests == 0 && report == 0 ))

elab:
	cd $(ROOT) && $(call ELAB,$(TOP),$(TOP_LIST))
	cd $(ROOT) && mkdir -p $(BUILD)/elab && for build in $(UNIT_BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  printf -- '-f rtl/common.f\n-f %s\n' $$list > $(BUILD)/elab/$$top.f; \
	  echo "elab $$top"; \
	  $(call ELAB,$$top,$(BUILD)/elab/$$top.f) || exit 1; \
	done

# Run the models' own build where it exists, else check each model here
model:
	@command -v rumur >/dev/null || $$([[ $$(id -u) == 0 ]] || echo sudo) apt-get install -y rumur
	@if [[ -f $(MURPHI_DIR)/Makefile ]]; then \
	  $(MAKE) -C $(MURPHI_DIR) CFLAGS="$(MURPHI_CFLAGS)"; \
	else \
	  models=$$(ls $(MURPHI_DIR)/*.m 2>/dev/null); \
	  [[ -n $$models ]] || { echo "no Murphi models in $(MURPHI_DIR)"; exit 1; }; \
	  mkdir -p $(BUILD)/murphi; \
	  for model in $$models; do \
	    name=$$(basename $$model .m); \
	    echo "model $$name"; \
	    rumur $$model --output $(BUILD)/murphi/$$name.c || exit 1; \
	    cc $(MURPHI_CFLAGS) -o $(BUILD)/murphi/$$name $(BUILD)/murphi/$$name.c -lpthread || exit 1; \
	    timeout $(MODEL_TIMEOUT) $(BUILD)/murphi/$$name >$(BUILD)/murphi/$$name.log 2>&1; \
	    status=$$?; \
	    tail -n 5 $(BUILD)/murphi/$$name.log; \
	    if (( status == 124 )); then echo "model $$name FAILED: over $(MODEL_TIMEOUT) s"; exit 1; fi; \
	    grep -q 'No error found' $(BUILD)/murphi/$$name.log || \
	    { echo "model $$name FAILED"; exit 1; }; \
	  done; \
	fi

mutants:
	cd $(ROOT) && dv/mutants/run.sh --units dv/mutants/units_in_ci.txt

formal:
	cd $(ROOT) && BUILD=$(BUILD) dv/formal/run.sh

