# Synthesis and timing at the slow corner

SYNTH_DIR := $(BUILD)/synth
SYNTH_SDC := $(ROOT)/syn/stm_top.sdc
SYNTH_LISTS ?= rtl/asap7.f $(TOP_LIST)
SYNTH_DEFINES := STM_RAM_MACROS
SYNTH_UNITS := u_order u_bufmgr u_sched u_pacer u_regs

.PHONY: synth

synth:
	@mkdir -p $(SYNTH_DIR)
	@printf -- '-f %s\n' $(SYNTH_LISTS) > $(SYNTH_DIR)/files.f
	@echo "synth: $(TOP) from $(SYNTH_LISTS) into $(SYNTH_DIR)"
	cd $(ROOT) && $(SYNTH) $(addprefix -D,$(SYNTH_DEFINES)) $(TOP) $(SYNTH_DIR)/files.f $(SYNTH_SDC) $(SYNTH_DIR) $(SYNTH_UNITS) 2>&1 | tee $(SYNTH_DIR)/synth.log
	cd $(ROOT) && python3 syn/report.py $(SYNTH_DIR) $(SYNTH_UNITS) | tee $(SYNTH_DIR)/summary.txt
