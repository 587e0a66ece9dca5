# Equivalence (eqcheck) and gate-level simulation (poppy) of the synthesized netlists

.PHONY: equiv gate gate-test gate-reset gate-force

EQUIV_DIR    := $(BUILD)/equiv
GATE_DIR     := $(BUILD)/gate
EQUIV_BUILDS ?= $(BUILDS)
EQUIV_BUDGET ?= 1800
GATE_SEED    ?= 1
GATE_TIMEOUT ?= 1800

# Netlists under proof; point one at a routed netlist to prove that instead
NETLIST_sr   ?= $(EQUIV_DIR)/sr/in/$(TOP).v
NETLIST_co   ?= $(EQUIV_DIR)/co/in/$(TOP).v
NETLIST_usrx ?= $(EQUIV_DIR)/usrx/in/$(TOP).v

# Gate-level testbenches of each block
ifeq ($(BLOCK),usrx)
GATE_TEST       ?= clean_fec
GATE_NETLIST    ?= $(NETLIST_usrx)
GATE_LIST_DIR   := dv/usrx/gate
GATE_TEST_LIST  := tb_gate
GATE_RESET_LIST := reset
else
GATE_TEST       ?= single_tcont
GATE_NETLIST    ?= $(NETLIST_sr)
GATE_LIST_DIR   := dv/gate
GATE_TEST_LIST  := tb_gate_sr
GATE_RESET_LIST := reset_sr
endif

STD_LIBS := $(addprefix $(LIB_DIR)/,\
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_LIBS  := $(foreach macro,$(MACROS),$(LIB_DIR)/$(macro).lib)
CELL_DIR    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS := $(sort $(wildcard $(CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(wildcard $(CELL_DIR)/empty.v)

# The block's synthesis list, before expansion
SYN_SOURCE_LIST := $(filter %_syn.f,$(FILE_LISTS))
SYN_SOURCES     := $(shell awk -f scripts/flist.awk $(SYN_SOURCE_LIST) 2> /dev/null) $(SDC) tools/synth.tcl

comma := ,
yaml_list = [$(subst $() ,$(comma) ,$(foreach item,$(1),'$(item)'))]

# Synthesis with its inner stages, which guide the proof
$(EQUIV_DIR)/%/in/$(TOP).v: $(SYN_SOURCES)
	@rm -f $@
	@mkdir -p $(@D)
	@awk -v stubs='$(STUBS)' -f scripts/flist.awk $(SYN_SOURCE_LIST) > $(EQUIV_DIR)/$*/olv_syn.f
	@echo "synth $* (with stages)"
	@SYNTH_EFFORT=$(SYNTH_EFFORT_$(BLOCK)) gatesyn tools/synth.tcl $(TOP) $(EQUIV_DIR)/$*/olv_syn.f $(SDC) $(@D) $(LIB_DIR) \
	  '$(MACROS)' "$(if $(filter co,$*),OLV_BUILD_CO)" $(JOBS) $(@D)/stages \
	  > $(EQUIV_DIR)/$*/synth.log 2>&1 \
	  || { tail -20 $(EQUIV_DIR)/$*/synth.log; rm -f $@; exit 1; }
	@sed 's/^/  /' $(@D)/summary.txt

# Reference from the RTL, the netlist copied beside it, the job, then the proof. eqcheck refuses
# inputs in its working folder and paths through links, so it runs in the real folder with every
# input one folder below. Only exit 0 is a pass: 2 (no answer) fails as well.
#
# control_rule is off because in mode replace eqcheck then finds no partner for the reset
# synchronizer's output register (which also drives pready) and gives no answer. reset_tree.py
# stands in for the rule: every clock pin must come from clk through buffers, and every set or
# reset pin from a tie cell, rst_n or the synchronizer through buffers and inverters.
equiv: $(foreach build,$(EQUIV_BUILDS),$(EQUIV_DIR)/$(build)/in/$(TOP).v)
	@for build in $(EQUIV_BUILDS); do \
	  case $$build in sr) netlist='$(NETLIST_sr)';; co) netlist='$(NETLIST_co)';; \
	    usrx) netlist='$(NETLIST_usrx)';; \
	    *) echo "equiv: unknown build $$build" >&2; exit 1;; esac; \
	  dir=$(EQUIV_DIR)/$$build; \
	  test -s "$$netlist" || { echo "equiv $$build: no netlist $$netlist" >&2; exit 1; }; \
	  cp "$$netlist" $$dir/in/net.v || exit 1; \
	  python3 dv/gate/reset_tree.py $$dir/in/net.v > $$dir/reset_tree.log 2>&1 \
	    || { tail -20 $$dir/reset_tree.log; exit 1; }; \
	  tail -1 $$dir/reset_tree.log | sed "s/^/equiv $$build: /"; \
	  rm -f $$dir/in/ref.v $$dir/in/ref.v.boxes $$dir/report.json $$dir/eqcheck.log; \
	  gatesyn ref --top $(TOP) $$(test $$build = co && echo "-D OLV_BUILD_CO") \
	    $(addprefix --lib ,$(MACRO_LIBS)) -o $$dir/in/ref.v --findings $$dir/ref.findings \
	    -f $$dir/olv_syn.f > $$dir/ref.log 2>&1 \
	    || { tail -20 $$dir/ref.log; exit 1; }; \
	  if grep -q '^stop' $$dir/ref.findings; then grep '^stop' $$dir/ref.findings; exit 1; fi; \
	  { echo "input_paths:"; \
	    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	    echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	    echo "verilog_design1_top: '$(TOP)'"; \
	    echo "verilog_design2_top: '$(TOP)'"; \
	    echo "liberty_files: $(call yaml_list,$(STD_LIBS) $(MACRO_LIBS))"; \
	    echo "mode: replace"; \
	    echo "golden_x: free"; \
	    echo "coarse_cells: true"; \
	    echo "clock: ['clk']"; \
	    echo "control_rule: off"; \
	    echo "hints: ['in/stages']"; \
	    echo "threads: $(JOBS)"; \
	    echo "budget_wall_s: $(EQUIV_BUDGET)"; \
	    echo "report_json: 'report.json'"; \
	    echo "log_file: 'eqcheck.log'"; \
	  } > $$dir/job.yaml; \
	  echo "equiv $$build: $$netlist"; \
	  start=$$(date +%s); \
	  ( cd "$$(realpath $$dir)" && timeout $$(($(EQUIV_BUDGET) + 300)) eqcheck --config job.yaml \
	    > run.log 2>&1 ); \
	  status=$$?; \
	  grep -h 'Verdict' $$dir/run.log | tail -1 | sed 's/^.*Verdict/  Verdict/'; \
	  echo "  exit $$status after $$(( $$(date +%s) - start )) s"; \
	  test $$status -eq 0 || exit 1; \
	done
	@echo "equiv: every netlist proved"

# Gate-level runs of one netlist with the kit's cell models and our macro models, from unknown
# state and without delays. A stand-in module of the top's name wraps the renamed netlist module.
# The copy is made on every run, since GATE_NETLIST may name an older file than the last one
$(GATE_DIR)/netlist.v: $(GATE_NETLIST) gate-force
	@mkdir -p $(@D)
	@test -s $< || { echo "gate: no netlist $<" >&2; exit 1; }
	@sed 's/^module $(TOP)\b/module $(TOP)_netlist/' $< > $@
	@grep -q '^module $(TOP)_netlist\b' $@ || { echo "gate: no module $(TOP) in $<" >&2; rm -f $@; exit 1; }

$(GATE_DIR)/%.f: $(GATE_LIST_DIR)/%.f $(GATE_DIR)/netlist.v
	@test -n '$(CELL_MODELS)' || { echo "gate: no cell models under $(FLOW_HOME)" >&2; exit 1; }
	@{ for model in $(CELL_MODELS); do echo "-v $$model"; done; \
	   echo $(GATE_DIR)/netlist.v; \
	   awk -f scripts/flist.awk $<; } > $@

GATE_SIM = timeout $(GATE_TIMEOUT) poppy sim -nospecify --timescale 1ns/10ps --seed $(GATE_SEED)

gate-test: $(GATE_DIR)/$(GATE_TEST_LIST).f
	@echo "gate: $(GATE_TEST) on $(GATE_NETLIST)"
	@start=$$(date +%s); \
	$(GATE_SIM) -f $< --top tb +TEST=$(GATE_TEST) > $(GATE_DIR)/$(GATE_TEST).log 2>&1; \
	status=$$?; \
	tail -3 $(GATE_DIR)/$(GATE_TEST).log | sed 's/^/  /'; \
	echo "  exit $$status after $$(( $$(date +%s) - start )) s"; \
	test $$status -eq 0 && grep -qx PASS $(GATE_DIR)/$(GATE_TEST).log

gate-reset: $(GATE_DIR)/$(GATE_RESET_LIST).f
	@echo "gate: reset check on $(GATE_NETLIST)"
	@start=$$(date +%s); \
	$(GATE_SIM) -f $< --top tb_reset > $(GATE_DIR)/reset.log 2>&1; \
	status=$$?; \
	tail -3 $(GATE_DIR)/reset.log | sed 's/^/  /'; \
	echo "  exit $$status after $$(( $$(date +%s) - start )) s"; \
	test $$status -eq 0 && grep -qx PASS $(GATE_DIR)/reset.log

gate: gate-test gate-reset
	@echo "gate: passed"

gate-force:
