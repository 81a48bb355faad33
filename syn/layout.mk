# Layout of every unit of stm_top

LAYOUT_DIR := $(BUILD)/layout
LAYOUT_SETTINGS_DIR := $(ROOT)/syn/layout
LAYOUT_UNITS_FILE := $(LAYOUT_SETTINGS_DIR)/units.tsv
LAYOUT_UNITS := $(shell awk -F'\t' '!/^\#/ && NF && $$1 != "unit" {print $$1}' $(LAYOUT_UNITS_FILE))
LAYOUT_SOURCES := $(wildcard $(ROOT)/rtl/*.f $(ROOT)/rtl/*/*.sv $(ROOT)/rtl/*/*/*.sv)
LAYOUT_SETTINGS := $(LAYOUT_UNITS_FILE) $(wildcard $(LAYOUT_SETTINGS_DIR)/*.mk $(LAYOUT_SETTINGS_DIR)/*.tcl) $(SYNTH_SDC)

# Column of a unit in the units file: $(call layout_field,unit,column)
layout_field = $(filter-out -,$(shell awk -F'\t' '$$1 == "$(1)" {print $$$(2)}' $(LAYOUT_UNITS_FILE)))

.PHONY: pnr pnr-layout $(addprefix pnr-layout-,$(LAYOUT_UNITS))

pnr: pnr-layout

# Lay out every unit even after one fails, then check them all
pnr-layout:
	-$(MAKE) -k $(foreach unit,$(LAYOUT_UNITS),$(LAYOUT_DIR)/$(unit)/flow.status)
	cd $(ROOT) && python3 syn/layout_report.py $(LAYOUT_DIR) $(LAYOUT_UNITS) | tee $(LAYOUT_DIR)/summary.txt

define LAYOUT_UNIT_RULES
pnr-layout-$(1):
	-$$(MAKE) $(LAYOUT_DIR)/$(1)/flow.status
	cd $(ROOT) && python3 syn/layout_report.py $(LAYOUT_DIR) $(1)

# Synthesize the unit at its size
$(LAYOUT_DIR)/$(1)/synth/netlist.v: $(LAYOUT_SOURCES) $(LAYOUT_UNITS_FILE) $(TOOLS_DIR)/synth.tcl $(SYNTH_SDC)
	@rm -rf $(LAYOUT_DIR)/$(1)/synth
	@mkdir -p $(LAYOUT_DIR)/$(1)/synth
	@printf -- '-f %s\n' $(call layout_field,$(1),3) > $(LAYOUT_DIR)/$(1)/synth/files.f
	@echo "layout: synthesizing $(1) as $(call layout_field,$(1),2) with $(or $(call layout_field,$(1),4),its default sizes)"
	cd $(ROOT) && $(SYNTH) $(addprefix -D,$(SYNTH_DEFINES)) $(addprefix -P,$(call layout_field,$(1),4)) \
	  $(addprefix -K,$(sort $(foreach part,$(call layout_field,$(1),5),$(lastword $(subst :, ,$(part)))))) \
	  $(call layout_field,$(1),2) $(LAYOUT_DIR)/$(1)/synth/files.f $(SYNTH_SDC) $(LAYOUT_DIR)/$(1)/synth \
	  > $(LAYOUT_DIR)/$(1)/synth/synth.log 2>&1
	mv $(LAYOUT_DIR)/$(1)/synth/$(call layout_field,$(1),2).v $$@

# Place and route the netlist, and keep the flow's exit status for the checks
$(LAYOUT_DIR)/$(1)/flow.status: $(LAYOUT_DIR)/$(1)/synth/netlist.v $(LAYOUT_SETTINGS)
	@rm -rf $(LAYOUT_DIR)/$(1)/flow $$@
	@mkdir -p $(LAYOUT_DIR)/$(1)/flow/results/asap7/$(1)/base
	cp $(LAYOUT_DIR)/$(1)/synth/netlist.v $(LAYOUT_DIR)/$(1)/flow/results/asap7/$(1)/base/1_2_yosys.v
	cp $(SYNTH_SDC) $(LAYOUT_DIR)/$(1)/flow/results/asap7/$(1)/base/1_2_yosys.sdc
	@echo "layout: placing and routing $(1)"
	cd $(LAYOUT_DIR)/$(1)/flow && start=$$$$(date +%s) && \
	  { $(LAYOUT_FLOW) DESIGN_CONFIG=$(LAYOUT_SETTINGS_DIR)/config.mk WORK_HOME=$(LAYOUT_DIR)/$(1)/flow \
	    LAYOUT_UNIT=$(1) LAYOUT_TOP=$(call layout_field,$(1),2) LAYOUT_NETLIST=$(LAYOUT_DIR)/$(1)/synth/netlist.v \
	    LAYOUT_SDC=$(SYNTH_SDC) LAYOUT_SETTINGS_DIR=$(LAYOUT_SETTINGS_DIR) \
	    -o $(LAYOUT_DIR)/$(1)/flow/results/asap7/$(1)/base/1_2_yosys.v \
	    -o $(LAYOUT_DIR)/$(1)/flow/results/asap7/$(1)/base/1_2_yosys.sdc \
	    finish > $(LAYOUT_DIR)/$(1)/flow.log 2>&1; status=$$$$?; } ; \
	  printf "status %s\nseconds %s\n" $$$$status $$$$(( $$$$(date +%s) - start )) > $$@
	@cat $$@
endef

$(foreach unit,$(LAYOUT_UNITS),$(eval $(call LAYOUT_UNIT_RULES,$(unit))))
