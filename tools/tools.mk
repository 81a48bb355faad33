# Team tool commands

TOOLS_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Simulation hook for the test runner
SIM_RUN := $(TOOLS_DIR)/sim_run.sh

# Design-rule read of a whole build: $(call ELAB,top,file_list)
ELAB = gatesyn lint --top $(1) --rules chip --no-latches -f $(2)

# Compile check of a bench without a run
SIM_CHECK := $(TOOLS_DIR)/sim_check.sh

# Synthesis at the slow corner: $(SYNTH) [-DNAME..] [-PNAME=VALUE..] [-KMODULE..] top file_list sdc out_dir unit..
SYNTH = gatesyn $(TOOLS_DIR)/synth.tcl

# Place and route
include $(TOOLS_DIR)/layout.mk
