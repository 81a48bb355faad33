# Equivalence of each unit's layout and gate-level simulation of the full design

EQUIV_DIR := $(BUILD)/equiv
GATE_DIR := $(BUILD)/gate

# Netlist that the proofs take: final (the routed one) or synth. A unit laid
# out in parts is proved as its parts' and rest's routed netlists joined.
EQUIV_NETLIST ?= final
routed_netlist = $(LAYOUT_DIR)/$(1)/flow/results/asap7/$(1)/base/6_final.v
equiv_routed = $(if $(call layout_parts,$(1)),$(EQUIV_DIR)/$(1)-routed.v,$(call routed_netlist,$(1)))
equiv_netlist = $(if $(filter synth,$(EQUIV_NETLIST)),$(LAYOUT_DIR)/$(1)/synth/netlist.v,$(call equiv_routed,$(1)))
equiv_input = $(if $(filter synth,$(EQUIV_NETLIST)),$(LAYOUT_DIR)/$(1)/synth/netlist.v,$(if $(call layout_parts,$(1)),$(EQUIV_DIR)/$(1)-routed.v,$(LAYOUT_DIR)/$(1)/flow.status))

# Top-level test that the full netlist runs, and the cycles of the reset check
GATE_TEST ?= header_unowned
GATE_SEED ?= 1
GATE_RESET_CYCLES ?= 4500
GATE_NETLIST := $(SYNTH_DIR)/$(TOP).v

PNR_PARTS += pnr-equiv pnr-gate

.PHONY: pnr-equiv $(addprefix pnr-equiv-,$(LAYOUT_UNITS)) pnr-gate pnr-gate-test pnr-gate-reset

# Prove every unit even after one fails, then list them all. The proofs run
# one at a time, because each may take up to EQUIV_MEMORY.
pnr-equiv:
	-$(MAKE) -j1 -k $(addprefix pnr-equiv-,$(LAYOUT_UNITS))
	@mkdir -p $(EQUIV_DIR)
	@printf '%-8s %-6s %8s  %s\n' unit exit seconds verdict | tee $(EQUIV_DIR)/summary.txt
	@for unit in $(LAYOUT_UNITS); do \
	  status=-; seconds=-; verdict="FAILED, no result"; \
	  [[ -f $(EQUIV_DIR)/$$unit/result.tsv ]] && IFS=$$'\t' read -r _ status seconds verdict < $(EQUIV_DIR)/$$unit/result.tsv; \
	  printf '%-8s %-6s %8s  %s\n' $$unit "$$status" "$$seconds" "$$verdict"; \
	done | tee -a $(EQUIV_DIR)/summary.txt
	@failed=$$(grep -v '^unit ' $(EQUIV_DIR)/summary.txt | grep -vc 'proved equal'); \
	echo "equiv: $$failed of $(words $(LAYOUT_UNITS)) units not proved ($(EQUIV_NETLIST) netlists)" | tee -a $(EQUIV_DIR)/summary.txt; \
	(( failed == 0 ))

define EQUIV_UNIT_RULES
pnr-equiv-$(1): $(call equiv_input,$(1))
	@mkdir -p $(EQUIV_DIR)
	cd $(ROOT) && $(EQUIV) $(1) $(call layout_field,$(1),2) $(LAYOUT_DIR)/$(1)/synth/files.f \
	  $(call equiv_netlist,$(1)) $(LAYOUT_DIR)/$(1)/synth/stages $(EQUIV_DIR)/$(1) \
	  $(addprefix -D,$(SYNTH_DEFINES)) $(addprefix -P,$(call layout_field,$(1),4))

ifneq ($(call layout_parts,$(1)),)
# Join the routed parts and rest into the unit
$(EQUIV_DIR)/$(1)-routed.v: $(foreach piece,$(call layout_pieces,$(1)),$(LAYOUT_DIR)/$(piece)/flow.status)
	@mkdir -p $(EQUIV_DIR)
	cd $(ROOT) && python3 syn/equiv_stitch.py $(LAYOUT_DIR)/$(1)/synth/netlist.v $(call layout_field,$(1),2) \
	  $(LAYOUT_DIR)/$(1)/parts/parts.tsv --output $$@ \
	  $(foreach part,$(call layout_parts,$(1)) rest,$(part)=$(call routed_netlist,$(1).$(part)))
endif
endef

$(foreach unit,$(LAYOUT_UNITS),$(eval $(call EQUIV_UNIT_RULES,$(unit))))

# Synthesize the full design where its netlist is missing or older than the RTL
$(GATE_NETLIST): $(LAYOUT_SOURCES) $(TOOLS_DIR)/synth.tcl $(SYNTH_SDC)
	$(MAKE) synth-netlist

# Run both gate-level checks even after one fails
pnr-gate:
	@failed=; \
	$(MAKE) --no-print-directory pnr-gate-test || failed="$$failed test"; \
	$(MAKE) --no-print-directory pnr-gate-reset || failed="$$failed reset"; \
	if [[ -n $$failed ]]; then echo "gate: FAILED:$$failed"; exit 1; fi; \
	echo "gate: both checks passed"

# One top-level test of the full netlist
pnr-gate-test: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	cd $(ROOT) && dv/gate/file_list.sh top $(GATE_NETLIST) > $(GATE_DIR)/top.f
	@echo "gate: running top test $(GATE_TEST) seed $(GATE_SEED) on $(GATE_NETLIST)"
	cd $(ROOT) && start=$$SECONDS; \
	$(GATE_SIM) $(GATE_DIR)/top.f $(GATE_DIR)/top $(GATE_SEED) +TEST=$(GATE_TEST) +SEED=$(GATE_SEED) \
	  > $(GATE_DIR)/test.log 2>&1; status=$$?; \
	cycles=$$(grep -o '^\[[0-9]*\]' $(GATE_DIR)/test.log | tail -n 1 | tr -d '[]'); \
	echo "gate: top test $(GATE_TEST) exit $$status, $$cycles cycles, $$((SECONDS - start)) s" | tee $(GATE_DIR)/test.txt; \
	(( status == 0 )) && grep -q '^TEST PASSED$$' $(GATE_DIR)/test.log && ! grep -q '^TEST FAILED' $(GATE_DIR)/test.log \
	  || { grep -m 5 'ERROR\|TEST FAILED\|error' $(GATE_DIR)/test.log; echo "gate: top test FAILED"; exit 1; }
	@echo "gate: top test passed"

# Reset from an unknown state, with every control output checked after it
pnr-gate-reset: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	cd $(ROOT) && dv/gate/file_list.sh reset $(GATE_NETLIST) > $(GATE_DIR)/reset.f
	@echo "gate: reset check of $(GATE_NETLIST) over $(GATE_RESET_CYCLES) cycles"
	cd $(ROOT) && start=$$SECONDS; \
	$(GATE_SIM) $(GATE_DIR)/reset.f $(GATE_DIR)/reset 1 +CHECK_CYCLES=$(GATE_RESET_CYCLES) \
	  > $(GATE_DIR)/reset.log 2>&1; status=$$?; \
	echo "gate: reset check exit $$status, $$((SECONDS - start)) s" | tee $(GATE_DIR)/reset.txt; \
	grep '^\[[0-9]*\] o_\|before the first' $(GATE_DIR)/reset.log; \
	(( status == 0 )) && grep -q '^TEST PASSED$$' $(GATE_DIR)/reset.log && ! grep -q '^TEST FAILED' $(GATE_DIR)/reset.log \
	  || { grep -m 12 'ERROR\|TEST FAILED\|error' $(GATE_DIR)/reset.log; echo "gate: reset check FAILED"; exit 1; }
	@echo "gate: reset check passed"
