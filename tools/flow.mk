GATESYN ?= gatesyn
POPPY ?= poppy
LAYPNR ?= laypnr
EQCHECK ?= eqcheck

# the four-state event simulator
SIMULATORS += fourstate

# log lines that fail a step
GATESYN_LINT_FAILURE := ^(ERROR|Warning):
GATESYN_SYNTH_FAILURE := ^(ERROR|Warning):|\[SDC-[0-9]+\]|\[FLOW-042\]

# synthesis warnings that are accepted, each with its reason:
# the clock-gate wrapper's enable latch is the one intended latch, and it is
# transparent only while the clock is low
GATESYN_SYNTH_ALLOWED := \[SV-227\] rtl/common/sacq_clock_gate\.v: \[SV-259\] rtl/common/sacq_clock_gate\.v:

# elaboration check
ELAB_DIR := $(BUILD_DIR)/elab
ELAB_OPTIONS = --rules chip --no-latches --clock clk --reset rst_n -I $(INCLUDE_DIR) \
	--blackbox sacq_clock_gate $(addprefix --blackbox ,$(MACROS)) $(addprefix --ours ,$(MODEL_FILES))

# $(call elab_check,top,file list,folder)
define elab_check
	@rm -rf $(3) && mkdir -p $(3)
	@status=0; $(GATESYN) --run-record $(3)/run.json lint --top $(1) $(ELAB_OPTIONS) --lists $(3)/ -f $(2) \
		> $(3)/lint.log 2>&1 || status=$$?; \
	$(PYTHON) tools/check_run.py --step "elab $(1)" --status $$status --log $(3)/lint.log \
		--record $(3)/run.json --fail '$(GATESYN_LINT_FAILURE)' --empty $(3)/latch.txt --exists $(3)/seq.txt
endef

elab: $(addprefix elab-,$(BUILDS))

elab-%: FORCE
	$(call elab_check,$*,rtl/$*.f,$(ELAB_DIR)/$*)

# one top of any file list, for the flow's own tests
elab-one: FORCE
	$(call elab_check,$(ELAB_TOP),$(ELAB_LIST),$(ELAB_OUT))

# synthesis
SYNTH_DIR := $(BUILD_DIR)/synth
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/, \
	asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(foreach macro,$(MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

synth: $(addprefix synth-,$(BUILDS))
	@for build in $(BUILDS); do sed "s/^/$$build /" $(SYNTH_DIR)/$$build/slack.txt; done > $(SYNTH_DIR)/slack.txt
	@echo "synth: worst setup slack in ps by build and clock in $(SYNTH_DIR)/slack.txt"

# $(call synth_run,top,file list,folder)
define synth_run
	@[[ -n "$${FLOW_HOME:-}" && -d "$(ASAP7_LIB_DIR)" ]] || \
		{ echo "synth: FLOW_HOME must name the OpenROAD flow folder that holds platforms/asap7" >&2; exit 1; }
	@for lib in $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS); do \
		[[ -f $$lib ]] || { echo "synth: missing library $$lib" >&2; exit 1; }; done
	@rm -rf $(3) && mkdir -p $(3)
	@echo "synth: $(1) (log $(3)/synth.log)"
	@status=0; $(GATESYN) --run-record $(3)/run.json tools/synth.tcl top=$(1) files=$(2) \
		include=$(INCLUDE_DIR) sdc=$(SDC) out=$(3) threads=$(NPROC) \
		cell_libs="$(SYNTH_CELL_LIBS)" macro_libs="$(SYNTH_MACRO_LIBS)" dont_use="$(SYNTH_DONT_USE)" \
		> $(3)/synth.log 2>&1 || status=$$?; \
	$(PYTHON) tools/check_run.py --step "synth $(1)" --status $$status --log $(3)/synth.log \
		--record $(3)/run.json --fail '$(GATESYN_SYNTH_FAILURE)' $(foreach allowed,$(GATESYN_SYNTH_ALLOWED),--allow '$(allowed)') \
		--exists $(3)/$(1).v --exists $(3)/results.txt --slack $(3)/slack.txt
endef

synth-%: FORCE
	$(call synth_run,$*,rtl/$*.f,$(SYNTH_DIR)/$*)

synth-one: FORCE
	$(call synth_run,$(SYNTH_TOP),$(SYNTH_LIST),$(SYNTH_OUT))

# simulation
POPPY_SIM = $(POPPY) sim -f $(TB_LIST) -I $(INCLUDE_DIR) --top $(TOP) --seed $(SEED) \
	$(if $(filter 1,$(RANDINIT)),--two-state=random:$(SEED) --two-state-module $(DUT)) \
	$(if $(DPI_SRCS),-sv_lib $(abspath $(DPI_LIB))) \
	$(if $(filter 1,$(WAVES)),-vcd $(SIM_OUT)/waves.vcd) $(SIM_PLUSARGS)

sim-build-fourstate: sim-check $(if $(DPI_SRCS),$(DPI_LIB))
	$(POPPY) sim --lint-only -f $(TB_LIST) -I $(INCLUDE_DIR) --top $(TOP)

sim-fourstate: sim-check $(if $(DPI_SRCS),$(DPI_LIB))
	$(call run_sim,$(POPPY_SIM))

# tools
flow-tools-check:
	@for tool in $(GATESYN) $(POPPY) $(LAYPNR) $(EQCHECK); do \
		command -v $$tool > /dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; done
	@$(GATESYN) --version
	@$(POPPY) --version
	@$(LAYPNR) -version
	@$(EQCHECK) --version

.PHONY: elab-one synth-one flow-tools-check sim-build-fourstate sim-fourstate
