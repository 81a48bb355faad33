# Team tool commands

TOOLS_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Simulation hook for the test runner
SIM_RUN := $(TOOLS_DIR)/sim_run.sh

# Design-rule read of a whole build: $(call ELAB,top,file_list)
ELAB = gatesyn lint --top $(1) --rules chip --no-latches -f $(2)

# Compile check of a bench without a run
SIM_CHECK := $(TOOLS_DIR)/sim_check.sh

# Synthesis at the slow corner, with the inner stages for the equivalence checker
# under -stages: $(SYNTH) [-DNAME..] [-PNAME=VALUE..] [-KMODULE..] [-stages] top file_list sdc out_dir unit..
SYNTH = gatesyn $(TOOLS_DIR)/synth.tcl

# Equivalence of a netlist with its RTL, or with "-" for the netlist the
# reference alone, with the modules given by -B as boxes:
# $(EQUIV) name top[:netlist_top] file_list netlist|- stages_dir|- work_dir [-DNAME..] [-PNAME=VALUE..] [-BMODULE..]
# EQUIV_REFERENCE names the in/ folder of a reference written before.
EQUIV := $(TOOLS_DIR)/equiv.sh

# Gate-level simulation from an unknown start: $(GATE_SIM) file_list work_dir seed [+plusarg..]
GATE_SIM := $(TOOLS_DIR)/gate_sim.sh

# Place and route
include $(TOOLS_DIR)/layout.mk
