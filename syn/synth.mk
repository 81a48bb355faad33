# Synthesis and timing at the slow corner

SYNTH_DIR := $(BUILD)/synth
SYNTH_SDC := $(ROOT)/syn/stm_top.sdc
SYNTH_LIST ?= $(TOP_LIST)
SYNTH_UNITS := u_order u_bufmgr u_sched u_pacer u_regs

.PHONY: synth

synth:
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: $(TOP) from $(SYNTH_LIST) into $(SYNTH_DIR)"
	cd $(ROOT) && $(SYNTH) $(TOP) $(SYNTH_LIST) $(SYNTH_SDC) $(SYNTH_DIR) $(SYNTH_UNITS) 2>&1 | tee $(SYNTH_DIR)/synth.log
	cd $(ROOT) && python3 syn/report.py $(SYNTH_DIR) $(SYNTH_UNITS) | tee $(SYNTH_DIR)/summary.txt
