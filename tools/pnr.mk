# Layout of one build: laypnr under the stock OpenROAD-flow-scripts, from gatesyn's netlist

FLOW_HOME  ?= /opt/orfs/flow
PNR_TOOL   ?= $(shell command -v laypnr)

# Settings of each block's layout; one report script serves both
PNR_REPORT := syn/pnr/report.tcl
ifeq ($(BLOCK),usrx)
PNR_BUILD  ?= usrx
PNR_CONFIG := syn/usrx/config.mk
else
PNR_BUILD  ?= sr
PNR_CONFIG := syn/pnr/config.mk
endif

PNR_DIR     = $(BUILD)/pnr/$(PNR_BUILD)
PNR_WORK    = $(abspath $(PNR_DIR))
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(TOP)/base
PNR_NETLIST = $(abspath $(BUILD)/synth/$(PNR_BUILD)/$(TOP).v)

# The flow's own synthesis is skipped: its two outputs are written here and -o keeps make from
# remaking them. The same -o also hides a changed netlist from the later steps, so pnr-flow always
# starts from an empty folder.
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS $(MAKE) --no-print-directory -C $(PNR_WORK) \
  -f $(FLOW_HOME)/Makefile \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc \
  DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) WORK_HOME=$(PNR_WORK) \
  FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$(PNR_TOOL) NUM_CORES=$(JOBS) \
  SYNTH_NETLIST_FILES=$(PNR_NETLIST)

.PHONY: pnr pnr-synth pnr-flow pnr-report pnr-check pnr-equiv

# Each step needs the one before, so a target reruns everything up to it
pnr: pnr-equiv

pnr-synth:
	@$(MAKE) --no-print-directory synth BUILDS=$(PNR_BUILD)

pnr-flow: pnr-synth
	@command -v laypnr > /dev/null || { echo "required tool 'laypnr' is not installed" >&2; exit 1; }
	@rm -rf $(PNR_WORK)
	@mkdir -p $(PNR_RESULTS)
	@cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	@cp $(SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@start=$$(date +%s); \
	$(PNR_FLOW) route > $(PNR_WORK)/flow.log 2>&1 \
	  || { tail -30 $(PNR_WORK)/flow.log; exit 1; }; \
	echo "flow wall time: $$(( $$(date +%s) - start )) s" > $(PNR_WORK)/wall_time.txt
	@cat $(PNR_WORK)/wall_time.txt

# Routed netlist and timing at both corners from the routed layout
pnr-report: pnr-flow
	@$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/$(PNR_REPORT) \
	  > $(PNR_WORK)/report.log 2>&1 || { tail -30 $(PNR_WORK)/report.log; exit 1; }

pnr-check: pnr-report
	@tools/pnr_check.sh $(PNR_WORK) $(SDC) $(TOP)

# Routed netlist against the RTL, through the equivalence rule of gate.mk
pnr-equiv: pnr-check
	@$(MAKE) --no-print-directory equiv EQUIV_BUILDS=$(PNR_BUILD) \
	  NETLIST_$(PNR_BUILD)=$(PNR_RESULTS)/$(TOP)_routed.v
