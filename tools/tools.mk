# Team tool commands

# Fix the folder while this file is the last one read
ifndef TOOLS_DIR
TOOLS_DIR     := $(dir $(lastword $(MAKEFILE_LIST)))
endif
TEAM_TOOLS    := poppy gatesyn laypnr eqcheck

# Simulation, through the wrapper the test runner calls
SIM_RUN       := $(TOOLS_DIR)sim

# Synthesis lint: no latch, loop, undriven or multiply driven net, macros as black boxes.
# A read that can pass the end of a vector (SV-276) fails the run, because simulation
# gives x there and the netlist any value.
ELAB_LOG      ?= build/elab/$(ELAB_TOP).log
ELAB_REFUSE   := SV-276
ELAB_RUN       = $(TOOLS_DIR)elab_lint --log $(ELAB_LOG) $(foreach code,$(ELAB_REFUSE),--refuse $(code)) -- \
                 gatesyn lint --top $(ELAB_TOP) --rules chip --no-latches \
                 $(foreach model,$(MACRO_MODELS),--ours $(model)) \
                 $(foreach cell,$(MACRO_CELLS),--blackbox $(cell)) \
                 -f $(ELAB_FILES)

# Synthesis at the slow corner, with timing reports
SYNTH_THREADS ?= $(shell nproc)
# Share of the SDC period the netlist is built for, so that it keeps margin
# against the reports' timing and layout; reports still use the SDC period
SYNTH_AIM     ?= 0.8
SYNTH_RUN      = gatesyn $(TOOLS_DIR)synth.tcl \
                 -top $(SYN_TOP) -filelist $(SYN_FILES) -sdc $(SYN_SDC) -out $(SYN_OUT) \
                 -threads $(SYNTH_THREADS) -effort 2 -aim $(SYNTH_AIM) \
                 $(foreach lib,$(SYN_LIBS),-lib $(lib)) \
                 $(foreach pattern,$(SYN_DONT_USE),-dont_use $(pattern))

# Equivalence of one unit's routed netlist with its RTL
EQUIV_RUN      = $(TOOLS_DIR)equiv.sh $(UNIT) $(UNIT_DIR)/$(UNIT).f \
                 $(PNR_WORK)/results/asap7/$(UNIT)/base/6_final.v $(UNIT_DIR)/$(UNIT)/stages \
                 $(EQUIV_DIR)/$(UNIT) $(EQUIV_WALL) $(EQUIV_THREADS) $(SYN_LIBS)

# Equivalence of one unit's RTL with the synthesized netlist of the same unit at another revision
EQUIV_RTL_RUN  = EQUIV_RESET=$(EQUIV_RESET) $(TOOLS_DIR)equiv.sh $(UNIT) $(UNIT_DIR)/$(UNIT).f \
                 $(BASE_UNITS)/$(UNIT)/$(UNIT).v $(BASE_UNITS)/$(UNIT)/stages \
                 $(EQUIV_RTL_DIR)/$(UNIT) $(EQUIV_WALL) $(EQUIV_THREADS) $(SYN_LIBS)

# Cell, register and area figures of a synthesis log, given as the last argument
SYNTH_FIGURES  = awk '/^== results/ { part = 1; next } /^== / { part = 0 } \
                 part && $$1 == "cells" { cells = $$2 } part && $$1 == "registers" { registers = $$2 } \
                 part && $$1 == "area" { area = $$2 } \
                 END { if (cells == "") { print "no results section"; exit 1 } \
                       printf "%s cells, %s registers, %s um2\n", cells, registers, area }'

# Layout: the stock flow, with the router as its OpenROAD
PNR_EXE       := $(shell command -v laypnr 2>/dev/null)
PNR_THREADS   ?= $(SYNTH_THREADS)
PNR_RUN        = $(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
                 DESIGN_NAME=$(PNR_DESIGN) OPENROAD_EXE=$(PNR_EXE) SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
                 WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_THREADS)

# Fail plainly when a team tool is missing
.PHONY: tools-check tools-versions
tools-check:
	@missing=0; for tool in $(TEAM_TOOLS); do \
	    if command -v $$tool >/dev/null 2>&1; then echo "found $$tool"; \
	    else echo "missing tool: $$tool"; missing=1; fi; \
	done; exit $$missing

tools-versions:
	@for tool in $(TEAM_TOOLS); do $$tool --version 2>&1 | head -1; done
