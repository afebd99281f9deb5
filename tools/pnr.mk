# Place and route, equivalence and netlist simulation commands, included by the Makefile.

# PLACE AND ROUTE
# The stock OpenROAD flow scripts run on the router, which takes OpenROAD's command line.
PNR_EXE ?= $(shell command -v laypnr)
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(JOBS)

# A run: $(call PNR_RUN,netlist,output folder)
PNR_RUN = mkdir -p $(2) && cd $(2) && $(PNR_FLOW) ULM_NETLIST=$(1)

# Sign-off figures of a run: $(call PNR_SIGNOFF,netlist,output folder,log)
PNR_SIGNOFF = cd $(2) && $(PNR_FLOW) ULM_NETLIST=$(1) run RUN_SCRIPT=$(CURDIR)/pnr/signoff.tcl \
  RUN_LOG_NAME_STEM=signoff > $(3) 2>&1

# NETLIST SIMULATION
# $(call NETLIST_SIM,file list,top,log,plusargs,test name): the cell models without their timing, from an
# unknown state
NETLIST_SIM = poppy sim -f $(1) --top $(2) $(4) -nospecify > $(3) 2>&1 && grep -q "RESULT: PASS $(5)" $(3)

# Every flip-flop of the cell models at a random value instead of x, as silicon powers up
NETLIST_RANDOM_START = -initreg random:1
