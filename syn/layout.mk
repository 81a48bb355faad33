# Layout of every unit of stm_top

LAYOUT_DIR := $(BUILD)/layout
LAYOUT_SETTINGS_DIR := $(ROOT)/syn/layout
LAYOUT_UNITS_FILE := $(LAYOUT_SETTINGS_DIR)/units.tsv
LAYOUT_UNITS := $(shell awk -F'\t' '!/^\#/ && NF && $$1 != "unit" {print $$1}' $(LAYOUT_UNITS_FILE))
LAYOUT_SOURCES := $(wildcard $(ROOT)/rtl/*.f $(ROOT)/rtl/*/*.sv $(ROOT)/rtl/*/*/*.sv)
LAYOUT_SETTINGS := $(LAYOUT_UNITS_FILE) $(wildcard $(LAYOUT_SETTINGS_DIR)/*.mk $(LAYOUT_SETTINGS_DIR)/*.tcl) $(SYNTH_SDC)

# Column of a unit in the units file: $(call layout_field,unit,column)
layout_field = $(filter-out -,$(shell awk -F'\t' '$$1 == "$(1)" {print $$$(2)}' $(LAYOUT_UNITS_FILE)))

# Layouts of a unit: the unit itself, or each of its parts and the rest
layout_parts = $(foreach part,$(call layout_field,$(1),5),$(firstword $(subst :, ,$(part))))
layout_pieces = $(if $(call layout_parts,$(1)),$(addprefix $(1).,$(call layout_parts,$(1)) rest),$(1))
LAYOUT_PIECES := $(foreach unit,$(LAYOUT_UNITS),$(call layout_pieces,$(unit)))

.PHONY: pnr pnr-layout $(addprefix pnr-layout-,$(LAYOUT_UNITS))

# Run every part of the release checks even after one fails, then fail if any did
PNR_PARTS := pnr-layout

pnr:
	@failed=; \
	for part in $(PNR_PARTS); do $(MAKE) --no-print-directory $$part || failed="$$failed $$part"; done; \
	if [[ -n $$failed ]]; then echo "pnr: FAILED:$$failed"; exit 1; fi; \
	echo "pnr: every part passed"

# Lay out every unit even after one fails, then check them all
pnr-layout:
	-$(MAKE) -k $(foreach piece,$(LAYOUT_PIECES),$(LAYOUT_DIR)/$(piece)/flow.status)
	cd $(ROOT) && python3 syn/layout_report.py $(LAYOUT_DIR) $(LAYOUT_PIECES) | tee $(LAYOUT_DIR)/summary.txt

# Place and route one netlist, and keep the flow's exit status for the checks:
# $(call layout_flow,piece,netlist,top)
define layout_flow
	@rm -rf $(LAYOUT_DIR)/$(1)/flow $(LAYOUT_DIR)/$(1)/flow.status
	@mkdir -p $(LAYOUT_DIR)/$(1)/flow/results/asap7/$(1)/base
	cp $(2) $(LAYOUT_DIR)/$(1)/flow/results/asap7/$(1)/base/1_2_yosys.v
	cp $(SYNTH_SDC) $(LAYOUT_DIR)/$(1)/flow/results/asap7/$(1)/base/1_2_yosys.sdc
	@echo "layout: placing and routing $(1)"
	cd $(LAYOUT_DIR)/$(1)/flow && start=$$$$(date +%s) && \
	  { $(LAYOUT_FLOW) DESIGN_CONFIG=$(LAYOUT_SETTINGS_DIR)/config.mk WORK_HOME=$(LAYOUT_DIR)/$(1)/flow \
	    LAYOUT_UNIT=$(1) LAYOUT_TOP=$(3) LAYOUT_NETLIST=$(2) \
	    LAYOUT_SDC=$(SYNTH_SDC) LAYOUT_SETTINGS_DIR=$(LAYOUT_SETTINGS_DIR) \
	    -o $(LAYOUT_DIR)/$(1)/flow/results/asap7/$(1)/base/1_2_yosys.v \
	    -o $(LAYOUT_DIR)/$(1)/flow/results/asap7/$(1)/base/1_2_yosys.sdc \
	    finish > $(LAYOUT_DIR)/$(1)/flow.log 2>&1; status=$$$$?; } ; \
	  printf "status %s\nseconds %s\n" $$$$status $$$$(( $$$$(date +%s) - start )) > $(LAYOUT_DIR)/$(1)/flow.status
	@echo "layout: $(1) ended with status $$$$(head -n 1 $(LAYOUT_DIR)/$(1)/flow.status | cut -d' ' -f2)"
endef

define LAYOUT_UNIT_RULES
pnr-layout-$(1):
	-$$(MAKE) -k $(foreach piece,$(call layout_pieces,$(1)),$(LAYOUT_DIR)/$(piece)/flow.status)
	cd $(ROOT) && python3 syn/layout_report.py $(LAYOUT_DIR) $(call layout_pieces,$(1))

# Synthesize the unit at its size
$(LAYOUT_DIR)/$(1)/synth/netlist.v: $(LAYOUT_SOURCES) $(LAYOUT_UNITS_FILE) $(TOOLS_DIR)/synth.tcl $(SYNTH_SDC)
	@rm -rf $(LAYOUT_DIR)/$(1)/synth
	@mkdir -p $(LAYOUT_DIR)/$(1)/synth
	@printf -- '-f %s\n' $(call layout_field,$(1),3) > $(LAYOUT_DIR)/$(1)/synth/files.f
	@echo "layout: synthesizing $(1) as $(call layout_field,$(1),2) with $(or $(call layout_field,$(1),4),its default sizes)"
	cd $(ROOT) && $(SYNTH) -stages $(addprefix -D,$(SYNTH_DEFINES)) $(addprefix -P,$(call layout_field,$(1),4)) \
	  $(addprefix -K,$(sort $(foreach part,$(call layout_field,$(1),5),$(lastword $(subst :, ,$(part)))))) \
	  $(call layout_field,$(1),2) $(LAYOUT_DIR)/$(1)/synth/files.f $(SYNTH_SDC) $(LAYOUT_DIR)/$(1)/synth \
	  > $(LAYOUT_DIR)/$(1)/synth/synth.log 2>&1
	mv $(LAYOUT_DIR)/$(1)/synth/$(call layout_field,$(1),2).v $$@

ifeq ($(call layout_parts,$(1)),)
$(LAYOUT_DIR)/$(1)/flow.status: $(LAYOUT_DIR)/$(1)/synth/netlist.v $(LAYOUT_SETTINGS)
	$(call layout_flow,$(1),$(LAYOUT_DIR)/$(1)/synth/netlist.v,$(call layout_field,$(1),2))
else
# Cut the parts out of the netlist
$(LAYOUT_DIR)/$(1)/parts/parts.tsv: $(LAYOUT_DIR)/$(1)/synth/netlist.v $(ROOT)/syn/layout_parts.py
	cd $(ROOT) && python3 syn/layout_parts.py $(LAYOUT_DIR)/$(1)/synth/netlist.v $(call layout_field,$(1),2) \
	  $(LAYOUT_DIR)/$(1)/parts $(call layout_field,$(1),5)

$(foreach part,$(call layout_parts,$(1)) rest,
$(LAYOUT_DIR)/$(1).$(part)/flow.status: $(LAYOUT_DIR)/$(1)/parts/parts.tsv $(LAYOUT_SETTINGS)
	$(call layout_flow,$(1).$(part),$(LAYOUT_DIR)/$(1)/parts/$(part).v,$$$$(awk '$$$$1 == "$(part)" {print $$$$2}' $(LAYOUT_DIR)/$(1)/parts/parts.tsv))
)
endif
endef

$(foreach unit,$(LAYOUT_UNITS),$(eval $(call LAYOUT_UNIT_RULES,$(unit))))
