
# The stock OpenROAD-flow-scripts on the router: $(LAYOUT_FLOW) VARIABLE=VALUE.. target
LAYOUT_ROUTER := $(shell command -v laypnr)
LAYOUT_FLOW = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(LAYOUT_ROUTER)
