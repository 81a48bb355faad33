# Equivalence of each unit's layout and gate-level simulation of the full design

EQUIV_DIR := $(BUILD)/equiv
GATE_DIR := $(BUILD)/gate

# Netlist that the proofs take: final (the routed one) or synth
EQUIV_NETLIST ?= final
routed_netlist = $(LAYOUT_DIR)/$(1)/flow/results/asap7/$(1)/base/6_final.v
equiv_netlist = $(if $(filter synth,$(EQUIV_NETLIST)),$(LAYOUT_DIR)/$(1)/synth/netlist.v,$(call routed_netlist,$(1)))
equiv_input = $(if $(filter synth,$(EQUIV_NETLIST)),$(LAYOUT_DIR)/$(1)/synth/netlist.v,$(LAYOUT_DIR)/$(1)/flow.status)

# A unit laid out in parts is proved piece by piece: each part against the RTL
# of its module at the sizes of its instance, and the rest against the unit's
# RTL with the parts' modules as boxes, compared at their pins.
# $(call equiv_piece_netlist,unit,piece) and $(call equiv_piece_input,unit,piece)
equiv_piece_netlist = $(if $(filter synth,$(EQUIV_NETLIST)),$(LAYOUT_DIR)/$(1)/parts/$(2).v,$(call routed_netlist,$(1).$(2)))
equiv_piece_input = $(if $(filter synth,$(EQUIV_NETLIST)),$(LAYOUT_DIR)/$(1)/parts/parts.tsv,$(LAYOUT_DIR)/$(1).$(2)/flow.status)
equiv_part_modules = $(sort $(foreach part,$(call layout_field,$(1),5),$(lastword $(subst :, ,$(part)))))
equiv_part_module = $(lastword $(subst :, ,$(filter $(2):%,$(call layout_field,$(1),5))))

# Top-level test that the full netlist runs, and the cycles of the reset check
GATE_TEST ?= header_unowned
GATE_SEED ?= 1
GATE_RESET_CYCLES ?= 4500
GATE_NETLIST := $(SYNTH_DIR)/$(TOP).v

PNR_PARTS += pnr-equiv pnr-gate

.PHONY: pnr-equiv $(addprefix pnr-equiv-,$(LAYOUT_UNITS)) pnr-gate pnr-gate-test pnr-gate-reset

# Prove every unit even after one fails, then list them all, with the pieces of
# a unit in parts below its row. The proofs run one at a time, because each may
# take up to EQUIV_MEMORY.
pnr-equiv:
	-$(MAKE) -j1 -k $(addprefix pnr-equiv-,$(LAYOUT_UNITS))
	@mkdir -p $(EQUIV_DIR)
	@printf '%-16s %-6s %8s  %s\n' unit exit seconds verdict | tee $(EQUIV_DIR)/summary.txt
	@for unit in $(LAYOUT_UNITS); do \
	  status=-; seconds=-; verdict="FAILED, no result"; \
	  [[ -f $(EQUIV_DIR)/$$unit/result.tsv ]] && IFS=$$'\t' read -r _ status seconds verdict < $(EQUIV_DIR)/$$unit/result.tsv; \
	  printf '%-16s %-6s %8s  %s\n' $$unit "$$status" "$$seconds" "$$verdict"; \
	  [[ -f $(EQUIV_DIR)/$$unit/pieces.tsv ]] && while IFS=$$'\t' read -r piece status seconds verdict; do \
	    printf '  %-14s %-6s %8s  %s\n' $$piece "$$status" "$$seconds" "$$verdict"; \
	  done < $(EQUIV_DIR)/$$unit/pieces.tsv; \
	done | tee -a $(EQUIV_DIR)/summary.txt
	@failed=$$(grep -v '^unit \|^ ' $(EQUIV_DIR)/summary.txt | grep -vc 'proved equal'); \
	echo "equiv: $$failed of $(words $(LAYOUT_UNITS)) units not proved ($(EQUIV_NETLIST) netlists)" | tee -a $(EQUIV_DIR)/summary.txt; \
	(( failed == 0 ))

define EQUIV_UNIT_RULES
ifeq ($(call layout_parts,$(1)),)
pnr-equiv-$(1): $(call equiv_input,$(1))
	@mkdir -p $(EQUIV_DIR)
	cd $(ROOT) && $(EQUIV) $(1) $(call layout_field,$(1),2) $(LAYOUT_DIR)/$(1)/synth/files.f \
	  $(call equiv_netlist,$(1)) $(LAYOUT_DIR)/$(1)/synth/stages $(EQUIV_DIR)/$(1) \
	  $(addprefix -D,$(SYNTH_DEFINES)) $(addprefix -P,$(call layout_field,$(1),4))
else
.PHONY: $(foreach piece,$(call layout_parts,$(1)) rest,pnr-equiv-$(1).$(piece))

# Prove every piece even after one fails, then give the unit one row
pnr-equiv-$(1):
	@rm -rf $(EQUIV_DIR)/$(1) $(foreach piece,$(call layout_parts,$(1)) rest,$(EQUIV_DIR)/$(1).$(piece)/result.tsv)
	-$(MAKE) --no-print-directory -j1 -k $(foreach piece,rest $(call layout_parts,$(1)),pnr-equiv-$(1).$(piece))
	cd $(ROOT) && python3 syn/equiv_pieces.py $(1) $(EQUIV_DIR) rest $(call layout_parts,$(1))

# Write the unit's reference with the parts' modules as boxes
$(EQUIV_DIR)/$(1).boxes/in/ref.v: $(LAYOUT_DIR)/$(1)/parts/parts.tsv
	@mkdir -p $(EQUIV_DIR)
	cd $(ROOT) && $(EQUIV) $(1).boxes $(call layout_field,$(1),2) $(LAYOUT_DIR)/$(1)/synth/files.f - - $(EQUIV_DIR)/$(1).boxes \
	  $(addprefix -D,$(SYNTH_DEFINES)) $(addprefix -P,$(call layout_field,$(1),4)) $(addprefix -B,$(call equiv_part_modules,$(1)))

# List each part's box and the sizes of its instance
$(EQUIV_DIR)/$(1).parts.tsv: $(EQUIV_DIR)/$(1).boxes/in/ref.v
	cd $(ROOT) && python3 syn/equiv_stitch.py $(LAYOUT_DIR)/$(1)/synth/netlist.v $(call layout_field,$(1),2) \
	  $(LAYOUT_DIR)/$(1)/parts/parts.tsv $$< --table $$@

# Join the rest to the boxes
$(EQUIV_DIR)/$(1).rest.v: $(EQUIV_DIR)/$(1).boxes/in/ref.v $(call equiv_piece_input,$(1),rest)
	cd $(ROOT) && python3 syn/equiv_stitch.py $(LAYOUT_DIR)/$(1)/synth/netlist.v $(call layout_field,$(1),2) \
	  $(LAYOUT_DIR)/$(1)/parts/parts.tsv $$< --rest $(call equiv_piece_netlist,$(1),rest) --output $$@

$(foreach part,$(call layout_parts,$(1)),
pnr-equiv-$(1).$(part): $(EQUIV_DIR)/$(1).parts.tsv $(call equiv_piece_input,$(1),$(part))
	cd $(ROOT) && $(EQUIV) $(1).$(part) $(call equiv_part_module,$(1),$(part)):$$$$(awk -F'\t' '$$$$1 == "$(part)" {print $$$$3}' $(EQUIV_DIR)/$(1).parts.tsv) \
	  $(LAYOUT_DIR)/$(1)/synth/files.f $(call equiv_piece_netlist,$(1),$(part)) $(LAYOUT_DIR)/$(1)/synth/stages $(EQUIV_DIR)/$(1).$(part) \
	  $(addprefix -D,$(SYNTH_DEFINES)) $$$$(awk -F'\t' '$$$$1 == "$(part)" {gsub(/[^ ]+/, "-P&", $$$$4); print $$$$4}' $(EQUIV_DIR)/$(1).parts.tsv)
)

pnr-equiv-$(1).rest: $(EQUIV_DIR)/$(1).rest.v
	cd $(ROOT) && EQUIV_REFERENCE=$(EQUIV_DIR)/$(1).boxes/in $(EQUIV) $(1).rest $(call layout_field,$(1),2) \
	  $(LAYOUT_DIR)/$(1)/synth/files.f $$< $(LAYOUT_DIR)/$(1)/synth/stages $(EQUIV_DIR)/$(1).rest \
	  $(addprefix -D,$(SYNTH_DEFINES)) $(addprefix -P,$(call layout_field,$(1),4))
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
