# Hronov-EME layout settings for ASAP7

export DESIGN_NAME     ?= hem_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM         = asap7

PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Sources, or the netlist when synthesis ran ahead of the flow
ifneq ($(SYNTH_NETLIST_FILES),)
export VERILOG_FILES         = $(SYNTH_NETLIST_FILES)
else
export VERILOG_FILES        ?= $(addprefix $(PROJECT_DIR)/,$(shell sed -e 's#//.*##' -e '/^[+-]/d' $(PROJECT_DIR)/rtl/hem_top.f))
endif
export VERILOG_INCLUDE_DIRS  = $(PROJECT_DIR)/rtl/include
export SDC_FILE             ?= $(PROJECT_DIR)/syn/hem_top.sdc

# PDK memories
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# Reset release timed from the clock tree on
export PRE_CTS_TCL = $(PROJECT_DIR)/syn/reset_release.tcl

# Hold repair, with a second pass after the clock tree
export HOLD_SLACK_MARGIN ?= 20
export POST_CTS_TCL       = $(PROJECT_DIR)/syn/hold_repair.tcl

# Pins on every track, because the units have thousands of port bits
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Units whose pins need a longer die edge than their cells
ifneq ($(filter $(DESIGN_NAME),hem_regs hem_frame_ctrl hem_dma),)
export CORE_UTILIZATION = 25
endif

# The memories have no GDS in the platform
export GDS_ALLOW_EMPTY = fake.*

# Slack by corner and unrouted nets, in reports/.../6_layout.rpt
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/layout_report.tcl
