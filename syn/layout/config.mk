# Layout of one unit on ASAP7

# Unit from the layout make include
export PLATFORM = asap7
export DESIGN_NAME = $(LAYOUT_TOP)
export DESIGN_NICKNAME = $(LAYOUT_UNIT)
export SDC_FILE = $(LAYOUT_SDC)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export VERILOG_FILES = $(LAYOUT_NETLIST)

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros that the netlist uses
LAYOUT_MACROS := $(sort $(shell grep -o 'fakeram7_[0-9]*x[0-9]*' $(LAYOUT_NETLIST)))
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.6
export MACRO_PLACE_HALO ?= 2 2

# Repair hold with a few picoseconds to spare, because repair at the slow
# corner can leave the fast corner just short
export HOLD_SLACK_MARGIN ?= 5

# Units whose ports outnumber the pin places of a die sized by utilisation
ifneq ($(filter $(LAYOUT_UNIT),regs pacer),)
export CORE_UTILIZATION = 25
endif

# Checks of the finished layout
export POST_FINAL_REPORT_TCL = $(LAYOUT_SETTINGS_DIR)/final_checks.tcl
