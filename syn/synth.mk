# Synthesis and timing at the slow corner

SYNTH_DIR := $(BUILD)/synth
SYNTH_SDC := $(ROOT)/syn/stm_top.sdc
SYNTH_LISTS ?= rtl/asap7.f $(TOP_LIST)
SYNTH_DEFINES := STM_RAM_MACROS
SYNTH_UNITS := u_order u_bufmgr u_errmon u_sched u_pacer u_regs

.PHONY: synth synth-netlist

# Write the netlist and reports, then fail on a report that is missing or
# unread and on any negative slack
synth: synth-netlist
	cd $(ROOT) && python3 syn/report.py $(SYNTH_DIR) $(SYNTH_UNITS) | tee $(SYNTH_DIR)/summary.txt

synth-netlist:
	@mkdir -p $(SYNTH_DIR)
	@printf -- '-f %s\n' $(SYNTH_LISTS) > $(SYNTH_DIR)/files.f
	@echo "synth: $(TOP) from $(SYNTH_LISTS) into $(SYNTH_DIR)"
	cd $(ROOT) && $(SYNTH) $(addprefix -D,$(SYNTH_DEFINES)) $(TOP) $(SYNTH_DIR)/files.f $(SYNTH_SDC) $(SYNTH_DIR) $(SYNTH_UNITS) 2>&1 | tee $(SYNTH_DIR)/synth.log

# The ordered release unit alone at full size, for its release step
ORDER_SYNTH_DIR := $(BUILD)/synth_order
ORDER_SYNTH_UNITS := u_rob u_hold

.PHONY: synth-order

synth-order:
	@mkdir -p $(ORDER_SYNTH_DIR)
	@printf -- '-f %s\n' rtl/asap7.f rtl/common.f rtl/order.f > $(ORDER_SYNTH_DIR)/files.f
	@echo "synth: stm_order into $(ORDER_SYNTH_DIR)"
	cd $(ROOT) && $(SYNTH) $(addprefix -D,$(SYNTH_DEFINES)) stm_order $(ORDER_SYNTH_DIR)/files.f $(SYNTH_SDC) $(ORDER_SYNTH_DIR) $(ORDER_SYNTH_UNITS) 2>&1 | tee $(ORDER_SYNTH_DIR)/synth.log
	cd $(ROOT) && python3 syn/report.py $(ORDER_SYNTH_DIR) $(ORDER_SYNTH_UNITS) | tee $(ORDER_SYNTH_DIR)/summary.txt
