# Commands of the simulator (poppy) and of synthesis (gatesyn) behind make test, elab and synth

FLOW_HOME ?= /opt/orfs/flow
LIB_DIR   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
MACROS    := $(sort $(notdir $(basename $(wildcard rtl/macros/*.sv))))
SIM       ?= poppy

define_sr :=
define_co := -D OLV_BUILD_CO

# Synthesis effort of each block
SYNTH_EFFORT_dba  := high
SYNTH_EFFORT_usrx := medium

# The macro models are read as trusted text and stay black boxes
MACRO_BOXES := $(foreach macro,$(MACROS),--ours rtl/macros/$(macro).sv --blackbox $(macro))

FLOW_TOOLS := poppy gatesyn

check-tools:
	@for tool in $(FLOW_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "required tool '$$tool' is not installed" >&2; exit 1; }; \
	done

test: block-list
	@tools/run_tests.sh --build $(BUILD)/test --jobs $(JOBS) --sim $(SIM) --stubs '$(STUBS)' \
	  $(if $(TEST),--one '$(VARIANT)' '$(TEST)' '$(SEED)' '$(ARGS)',--list $(BLOCK_LIST))

elab: lists
	@for build in $(BUILDS); do \
	  echo "elab $$build"; \
	  case $$build in co) define="$(define_co)";; *) define="$(define_sr)";; esac; \
	  gatesyn lint --top $(TOP) --rules chip --no-latches $(MACRO_BOXES) $$define \
	    -f $(SYN_LIST) || exit 1; \
	done
	@echo "elab: clean"

synth: lists
	@for build in $(BUILDS); do \
	  mkdir -p $(BUILD)/synth/$$build; \
	  case $$build in co) define=OLV_BUILD_CO;; *) define=;; esac; \
	  SYNTH_EFFORT=$(SYNTH_EFFORT_$(BLOCK)) gatesyn tools/synth.tcl $(TOP) $(SYN_LIST) $(SDC) $(BUILD)/synth/$$build \
	    $(LIB_DIR) '$(MACROS)' "$$define" $(JOBS) > $(BUILD)/synth/$$build/synth.log 2>&1 \
	    || { tail -20 $(BUILD)/synth/$$build/synth.log; exit 1; }; \
	  echo "synth $$build:"; \
	  sed 's/^/  /' $(BUILD)/synth/$$build/summary.txt; \
	done

# Equivalence and gate-level runs
include tools/gate.mk

# Layout
include tools/pnr.mk
