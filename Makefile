# Olivet-DBA build entry points
#
# The commands of the simulator and of synthesis sit in tools/flow.mk, and their notes in tools/.

BUILD   ?= build
BLOCK   ?= dba
VARIANT ?=
TEST    ?=
SEED    ?= 1
ARGS    ?=
STUBS   ?=
JOBS    ?= $(shell nproc)
REGRESS ?= dv/regress.list

LISTS  := $(BUILD)/lists

# Each block has its own top, builds, file lists, lint waivers and constraints
ifeq ($(BLOCK),dba)
TOP         ?= olv_dba
BUILDS      := sr co
FILE_LISTS  := rtl/olv_sr.f rtl/olv_co.f rtl/olv_syn.f
SYN_LIST    := $(LISTS)/olv_syn.f
LINT_CONFIG := rtl/olv_lint.vlt
SDC         := syn/olv_dba.sdc
MUTANT_TABLE := dv/mutants/table.tsv
else ifeq ($(BLOCK),usrx)
TOP         := olv_usrx
BUILDS      := usrx
FILE_LISTS  := rtl/usrx/olv_usrx.f rtl/usrx/olv_usrx_syn.f
SYN_LIST    := $(LISTS)/olv_usrx_syn.f
LINT_CONFIG := rtl/usrx/olv_usrx_lint.vlt
SDC         := syn/usrx/olv_usrx.sdc
MUTANT_TABLE := dv/usrx/mutants/table.tsv
else
$(error BLOCK must be dba or usrx)
endif

.PHONY: help lists lint test elab synth clean check-tools

help:
	@echo "BLOCK=dba    the allocator (default); BLOCK=usrx the upstream burst receiver"
	@echo "make lint    lint both builds (Verilator -Wall and slang)"
	@echo "make test    run the block's lines of $(REGRESS) in parallel ($(JOBS) jobs)"
	@echo "             one test: make test VARIANT=sr|co|unit:LIST.f TEST=name SEED=n [ARGS=+plusargs]"
	@echo "make elab    chip rules on both builds: no latch, loop, undriven or multiply driven net"
	@echo "make synth   synthesize both builds for ASAP7 at 311.04 MHz into $(BUILD)/synth/"
	@echo "make pnr     place and route one build into $(BUILD)/pnr/ (sr, or PNR_BUILD=co; the"
	@echo "             receiver with BLOCK=usrx), then prove the routed netlist equal to the RTL"
	@echo "make equiv   prove the block's synthesized netlists equal to the RTL (NETLIST_sr=FILE,"
	@echo "             NETLIST_co=FILE or, with BLOCK=usrx, NETLIST_usrx=FILE for another netlist)"
	@echo "make gate    run the block's netlist (sr for the allocator) through one top-level test"
	@echo "             (GATE_TEST=name) and a reset check from X"
	@echo "make mutants apply the planted faults of dv/mutants/table.tsv and run their tests or proofs"
	@echo "make coverage line and branch coverage of rtl/ over $(REGRESS) into $(BUILD)/coverage/"
	@echo "make formal  run every proof under dv/formal/ into $(BUILD)/formal/"
	@echo "make header-check compile and run the receiver's register header check"
	@echo "make clean   remove $(BUILD)/"
	@echo "STUBS=dir    take sources missing from rtl/ from dir (local placeholders, never in CI)"

# The block's own lines of the regression list
BLOCK_LIST := $(BUILD)/regress_$(BLOCK).list

.PHONY: block-list
block-list:
	@mkdir -p $(BUILD)
	@awk -v block=$(BLOCK) -f scripts/block_list.awk $(REGRESS) > $(BLOCK_LIST)

# Flat file lists, nested lists expanded
lists:
	@mkdir -p $(LISTS)
	@for list in $(FILE_LISTS); do \
	  awk -v stubs='$(STUBS)' -f scripts/flist.awk $$list > $(LISTS)/$$(basename $$list) || exit 1; \
	done

# slang: parameterized code casts to widths that are sometimes already right
lint: lists
	@for build in $(BUILDS); do \
	  echo "lint $$build: verilator"; \
	  verilator --lint-only -Wall --quiet-stats --top-module $(TOP) $(LINT_CONFIG) \
	    -f $(LISTS)/olv_$$build.f || exit 1; \
	  echo "lint $$build: slang"; \
	  slang --quiet --top $(TOP) -Wextra -Wno-useless-cast -Werror \
	    -f $(LISTS)/olv_$$build.f || exit 1; \
	done
	@echo "lint: clean"

clean:
	rm -rf $(BUILD)

# Register header of the receiver, compiled and checked against its own field definitions
.PHONY: header-check
header-check:
	@mkdir -p $(BUILD)
	@gcc -std=c11 -Wall -Wextra -Werror -o $(BUILD)/regs_check dv/usrx/unit/regs_c/regs_check.c
	@$(BUILD)/regs_check

.PHONY: coverage formal

# The receiver's runs have folders of their own, so both blocks can run side by side. Its
# testbenches build at -O1, which takes seconds where the default took minutes.
COVERAGE_dba  := --build $(BUILD)/coverage --cover-all
COVERAGE_usrx := --build $(BUILD)/coverage_usrx --sources rtl/usrx/olv_usrx.f \
  --exclusions dv/usrx/coverage/exclusions --opt -O1 --cover-all --plan doc/usrx/test_plan.rst
FORMAL_dba    := --build $(BUILD)/formal
FORMAL_usrx   := --build $(BUILD)/formal_usrx --root dv/usrx/formal

coverage: block-list
	@scripts/coverage.sh $(COVERAGE_$(BLOCK)) --jobs $(JOBS) --list $(BLOCK_LIST)

# A receiver proof gets 20 minutes of wall time. The longest takes about four minutes of CPU, and
# the limit leaves room for a machine shared with other jobs.
formal:
	@$(if $(filter usrx,$(BLOCK)),FORMAL_TIMEOUT=$${FORMAL_TIMEOUT:-1200}) \
	  dv/formal/run.sh $(FORMAL_$(BLOCK)) --jobs $(JOBS)

.PHONY: mutants

# UNITS="olv_rpt olv_pk" keeps the faults of those units only
mutants:
	@JOBS=$(JOBS) MUTANT_BUILD=$(BUILD)/mutants/$(BLOCK) MUTANT_TABLE=$(MUTANT_TABLE) UNITS='$(UNITS)' \
	  bash dv/mutants/run.sh

include tools/flow.mk
