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
GATESYN_SYNTH_ALLOWED := \[SV-227\]\s\S*rtl/common/sacq_clock_gate\.v: \[SV-259\]\s\S*rtl/common/sacq_clock_gate\.v:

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

elab: $(addprefix elab-,$(BUILDS) $(TRK_BUILDS))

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

synth: $(addprefix synth-,$(BUILDS) $(TRK_BUILDS))
	@for build in $(BUILDS) $(TRK_BUILDS); do sed "s/^/$$build /" $(SYNTH_DIR)/$$build/slack.txt; done > $(SYNTH_DIR)/slack.txt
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
		include=$(INCLUDE_DIR) sdc=$(call sdc_of,$(1)) out=$(3) threads=$(NPROC) \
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
POPPY_OPTIONS ?=
SIM_THREADS ?=
SIM_ERROR_LIMIT ?=
POPPY_SIM = $(POPPY) sim $(POPPY_OPTIONS) $(if $(SIM_THREADS),--threads $(SIM_THREADS)) \
	$(if $(SIM_ERROR_LIMIT),--stop-after-errors $(SIM_ERROR_LIMIT)) \
	-f $(TB_LIST) -I $(INCLUDE_DIR) --top $(TOP) --seed $(SEED) \
	$(if $(filter 1,$(RANDINIT)),--two-state=random:$(SEED) --two-state-module $(DUT)) \
	$(if $(DPI_SRCS),-sv_lib $(abspath $(DPI_LIB))) \
	$(if $(filter 1,$(WAVES)),-vcd $(SIM_OUT)/waves.vcd) $(SIM_PLUSARGS)

sim-build-fourstate: sim-check $(if $(DPI_SRCS),$(DPI_LIB))
	$(POPPY) sim --lint-only -f $(TB_LIST) -I $(INCLUDE_DIR) --top $(TOP)

sim-fourstate: sim-check $(if $(DPI_SRCS),$(DPI_LIB))
	$(call run_sim,$(POPPY_SIM))

# layout
# Synthesis runs inside the environment of OpenROAD-flow-scripts through its
# run-yosys target, so it reads the same variables of syn/config.mk as the
# router. The router then takes that netlist; -o keeps the flow from running
# its own synthesis again.
PNR_DIR := $(BUILD_DIR)/pnr
PNR_CONFIG := syn/config.mk
PNR_CORES ?= 4
PNR_EQ_BUDGET ?= 3600

pnr_work = $(CURDIR)/$(PNR_DIR)/$(1)
pnr_results = $(call pnr_work,$(1))/results/asap7/$(1)/base
pnr_reports = $(call pnr_work,$(1))/reports/asap7/$(1)/base
pnr_logs = $(call pnr_work,$(1))/logs/asap7/$(1)/base
pnr_flow = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) SACQ_BUILD=$(1) \
	WORK_HOME=$(call pnr_work,$(1)) NUM_CORES=$(PNR_CORES) PNR_TOOL=laypnr

# The macros' Liberty files are read twice, once in the slow corner's list
# and once as ADDITIONAL_LIBS, and the first read stands.
GATESYN_PNR_ALLOWED := $(GATESYN_SYNTH_ALLOWED) \[LIB-010\]\s\S*/fakeram\S*\.lib:\scell\sfakeram

pnr-flow-check: FORCE
	@[[ -n "$${FLOW_HOME:-}" && -f "$(FLOW_HOME)/Makefile" && -d "$(ASAP7_LIB_DIR)" ]] || \
		{ echo "pnr: FLOW_HOME must name the OpenROAD flow folder that holds platforms/asap7" >&2; exit 1; }

pnr-synth-%: pnr-flow-check
	@rm -rf $(call pnr_work,$*)
	@mkdir -p $(call pnr_results,$*) $(call pnr_reports,$*) $(call pnr_logs,$*) $(call pnr_work,$*)/eq/in
	@echo "pnr: synthesis of $* (log $(PNR_DIR)/$*/synth.log)"
	@start=$$SECONDS; status=0; $(call pnr_flow,$*) YOSYS_EXE=$$(command -v $(GATESYN)) \
		RUN_YOSYS_ARGS="--run-record $(call pnr_reports,$*)/synth.run.json --orfs" \
		SYNTH_GATESYN_STAGES=$(call pnr_work,$*)/eq/in/stages run-yosys > $(call pnr_work,$*)/synth.log 2>&1 || status=$$?; \
	echo "pnr synth $*: $$((SECONDS - start)) s"; \
	$(PYTHON) tools/check_run.py --step "pnr synth $*" --status $$status --log $(call pnr_work,$*)/synth.log \
		--record $(call pnr_reports,$*)/synth.run.json --fail '$(GATESYN_SYNTH_FAILURE)' \
		$(foreach allowed,$(GATESYN_PNR_ALLOWED),--allow '$(allowed)') \
		--exists $(call pnr_results,$*)/1_2_yosys.v --exists $(call pnr_results,$*)/1_synth.sdc \
		--exists $(call pnr_reports,$*)/synth_stat.txt --exists $(call pnr_work,$*)/eq/in/stages/hints.lec
	@cp $(call sdc_of,$*) $(call pnr_results,$*)/1_2_yosys.sdc
	@echo "pnr: reference of $* for the equivalence check"
	@status=0; $(call pnr_flow,$*) YOSYS_EXE=$$(command -v $(GATESYN)) \
		RUN_YOSYS_ARGS="--run-record $(call pnr_reports,$*)/reference.run.json --orfs -ref $(call pnr_work,$*)/eq/in/ref.v" \
		run-yosys > $(call pnr_work,$*)/reference.log 2>&1 || status=$$?; \
	$(PYTHON) tools/check_run.py --step "pnr reference $*" --status $$status --log $(call pnr_work,$*)/reference.log \
		--record $(call pnr_reports,$*)/reference.run.json --fail '$(GATESYN_SYNTH_FAILURE)' \
		$(foreach allowed,$(GATESYN_PNR_ALLOWED),--allow '$(allowed)') \
		--exists $(call pnr_work,$*)/eq/in/ref.v --exists $(call pnr_work,$*)/eq/in/ref.v.boxes

pnr-layout-%: pnr-flow-check
	@[[ -f $(call pnr_results,$*)/1_2_yosys.v ]] || { echo "pnr: no netlist of $*, run make pnr-synth-$* first" >&2; exit 1; }
	@echo "pnr: layout of $* (log $(PNR_DIR)/$*/layout.log)"
	@start=$$SECONDS; status=0; $(call pnr_flow,$*) OPENROAD_EXE=$$(command -v $(LAYPNR)) \
		-o $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc \
		finish > $(call pnr_work,$*)/layout.log 2>&1 || status=$$?; \
	echo "pnr layout $*: $$((SECONDS - start)) s, exit status $$status"; \
	[[ $$status == 0 ]] || { tail -n 40 $(call pnr_work,$*)/layout.log; exit 1; }

# equivalence of the routed netlist and the RTL, macros compared at their pins;
# with two clocks the control rule is off, so glitches and crossings are not checked
PNR_EQ_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

pnr-eq-%: FORCE
	@[[ -f $(call pnr_results,$*)/6_final.v ]] || { echo "pnr: no routed netlist of $*" >&2; exit 1; }
	@cp $(call pnr_results,$*)/6_final.v $(call pnr_work,$*)/eq/in/final.v
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/final.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$*'"; \
	   echo "verilog_design2_top: '$*'"; \
	   echo "liberty_files:"; \
	   printf "  - '%s'\n" $(PNR_EQ_LIBS); \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk', 'fe_clk']"; \
	   echo "control_rule: off"; \
	   echo "hints: ['in/stages']"; \
	   echo "budget_wall_s: $(PNR_EQ_BUDGET)"; \
	   echo "threads: $(PNR_CORES)"; \
	   echo "report_json: final.json"; \
	   echo "log_file: final.log"; } > $(call pnr_work,$*)/eq/final.yaml
	@echo "pnr: equivalence of the routed $* and its RTL (log $(PNR_DIR)/$*/eq/final.out)"
	@cd $$(realpath $(call pnr_work,$*)/eq); start=$$SECONDS; status=0; \
	$(EQCHECK) --config final.yaml > final.out 2>&1 || status=$$?; \
	echo "pnr eqcheck $*: $$((SECONDS - start)) s, exit status $$status"; \
	tail -n 5 final.out; \
	[[ $$status == 0 ]] || { echo "pnr eqcheck $*: FAIL (only exit status 0 is a proof)" >&2; exit 1; }

# netlist runs
# The synthesized netlist of each build of GATES_BUILDS runs tests of its
# top-level testbench in the four-state simulator from unknown register values,
# without cell delays. A run passes on exit status 0, its summary line and the
# closing line of the check that the control outputs were known after reset.
GATES_BUILDS := sacq_small sacq_trk
GATES_DIR := $(PNR_DIR)/gates
gates_netlist = $(call pnr_results,$(1))/1_2_yosys.v
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATES_POPPY_OPTIONS = -nospecify --timescale 1ps/1ps --threads $(PNR_CORES)

# The small build runs smoke, and one_row, whose first job goes through every
# unit to a record and a hit that the model checks. The monitors bound into
# RTL modules that the flat netlist lacks are left out, and tb_measure and
# tb_power keep their packages but lose their binds. The bank probe stays,
# because the netlist keeps the macros' models.
GATES_SMALL_NETLIST = $(call gates_netlist,sacq_small)
GATES_SMALL_LIST := $(GATES_DIR)/tb_small_gates.f
GATES_SMALL_KNOWN := ^tb_gate_check: control outputs known on all [1-9][0-9]* clk edges after reset

# The tracking block's testbench feeds its model from monitors inside the
# units, which the flat netlist lacks. dv/tb/trk/tb_trk_gates.sv stands in for
# sacq_trk: it drives the outputs from a copy of the netlist renamed
# sacq_trk_netlist, runs the RTL top renamed sacq_trk_rtl beside it from the
# same pins, with the monitors bound there, and checks the netlist's control
# outputs and compares them with the RTL's. The testbench checks the netlist's
# outputs against the model.
GATES_TRK_NETLIST = $(call gates_netlist,sacq_trk)
GATES_TRK_DIR := $(GATES_DIR)/sacq_trk
GATES_TRK_LIST := $(GATES_TRK_DIR)/tb_trk_gates.f
GATES_TRK_KNOWN := ^tb_trk_gates: control outputs known in all [1-9][0-9]* clk and [1-9][0-9]* fe_clk cycles after reset, [1-9][0-9]* outputs compared with the RTL, 0 different$$

# each run: build, testbench, seed, plusargs and the summary lines it must print
gates_runs_sacq_small := smoke one_row
gates_runs_sacq_trk := trk_tr02_tick trk_hit_drops
GATES_RUNS := $(gates_runs_sacq_small) $(gates_runs_sacq_trk)

gates_build_smoke := sacq_small
gates_seed_smoke := 1
gates_args_smoke := +test=smoke
gates_pass_smoke := ^tb: smoke PASSED on sacq_small:

gates_build_one_row := sacq_small
gates_seed_one_row := 155
gates_args_one_row := +test=case +case=dv/tests/cases/one_row.case
gates_pass_one_row := ^tb: case PASSED on sacq_small: .*, [1-9][0-9]* records, [1-9][0-9]* hits,

gates_build_trk_tr02_tick := sacq_trk
gates_seed_trk_tr02_tick := 306
gates_args_trk_tr02_tick := +test=tr02_tick +seed=306
gates_pass_trk_tr02_tick := ^tb_trk: tr02_tick PASSED: [1-9][0-9]* checks, 0 errors, [1-9][0-9]* register accesses
gates_more_trk_tr02_tick := ^tb_trk: dumps [1-9][0-9]*, results [1-9][0-9]*,

gates_build_trk_hit_drops := sacq_trk
gates_seed_trk_hit_drops := 304
gates_args_trk_hit_drops := +test=hit_drops +seed=304
gates_pass_trk_hit_drops := ^tb_trk: hit_drops PASSED: [1-9][0-9]* checks, 0 errors, [1-9][0-9]* register accesses, [1-9][0-9]* hits,

gates_sim_sacq_small = TB=tb_small TOP=tb TB_LIST=$(GATES_SMALL_LIST) EXPECT="PASSED on sacq_small:"
gates_sim_sacq_trk = TB=tb_trk TOP=tb_trk TB_LIST=$(GATES_TRK_LIST) EXPECT="tb_trk: $(patsubst +test=%,%,$(firstword $(gates_args_$(1)))) PASSED"
gates_known_sacq_small := $(GATES_SMALL_KNOWN)
gates_known_sacq_trk := $(GATES_TRK_KNOWN)

pnr-gates: $(addprefix pnr-gates-,$(filter $(GATES_BUILDS),$(PNR_BUILDS)))

pnr-gates-sacq_small: FORCE
	@[[ -f $(GATES_SMALL_NETLIST) ]] || { echo "pnr: no netlist of sacq_small, run make pnr-synth-sacq_small first" >&2; exit 1; }
	@mkdir -p $(GATES_DIR)
	@sed '/^bind /,/^);/d' dv/tb/tb_measure.sv > $(GATES_DIR)/tb_measure.sv
	@sed '/^bind /,/^);/d' dv/tb/tb_power.sv > $(GATES_DIR)/tb_power.sv
	@{ sed -e 's:^-f rtl/sacq_small\.f$$:$(GATES_SMALL_NETLIST):' \
		-e '/^-f rtl\/checkers\.f$$/d' -e '/^dv\/tb\/tb_cover\.sv$$/d' \
		-e '/^dv\/tb\/tb_\(fft\|detector\|fine\)_monitor\.sv$$/d' \
		-e 's:^dv/tb/tb_power\.sv$$:$(GATES_DIR)/tb_power.sv:' \
		-e 's:^dv/tb/tb_measure\.sv$$:$(GATES_DIR)/tb_measure.sv\ndv/tb/tb_gate_check.sv:' dv/tb/tb_small.f; \
		printf '%s\n' $(ASAP7_CELL_MODELS); } > $(GATES_SMALL_LIST)
	@grep -qxF '$(GATES_SMALL_NETLIST)' $(GATES_SMALL_LIST) && grep -qxF dv/tb/tb_gate_check.sv $(GATES_SMALL_LIST) && \
		grep -qxF dv/tb/tb_bank_probe.sv $(GATES_SMALL_LIST) && \
		! grep -q '^-f rtl/sacq\|^-f rtl/checkers\|^dv/tb/tb_measure\.sv$$\|^dv/tb/tb_power\.sv$$\|_monitor\.sv$$\|^dv/tb/tb_cover\.sv$$' $(GATES_SMALL_LIST) || \
		{ echo "pnr: dv/tb/tb_small.f changed shape, $(GATES_SMALL_LIST) is not a netlist testbench" >&2; exit 1; }
	@$(MAKE) pnr-gates-runs GATES_BUILD=sacq_small

pnr-gates-sacq_trk: FORCE
	@[[ -f $(GATES_TRK_NETLIST) ]] || { echo "pnr: no netlist of sacq_trk, run make pnr-synth-sacq_trk first" >&2; exit 1; }
	@mkdir -p $(GATES_TRK_DIR)
	@sed 's/^module sacq_trk(/module sacq_trk_netlist(/' $(GATES_TRK_NETLIST) > $(GATES_TRK_DIR)/sacq_trk_netlist.v
	@sed 's/^module sacq_trk (/module sacq_trk_rtl (/' rtl/trk/sacq_trk.v > $(GATES_TRK_DIR)/sacq_trk_rtl.v
	@sed 's/^bind sacq_trk /bind sacq_trk_rtl /' dv/tb/trk/tb_trk_monitors.sv > $(GATES_TRK_DIR)/tb_trk_monitors.sv
	@sed 's:^rtl/trk/sacq_trk\.v$$:$(GATES_TRK_DIR)/sacq_trk_rtl.v:' rtl/sacq_trk.f > $(GATES_TRK_DIR)/sacq_trk_rtl.f
	@{ sed -e 's:^-f rtl/sacq_trk\.f$$:$(GATES_TRK_DIR)/sacq_trk_netlist.v\n-f $(GATES_TRK_DIR)/sacq_trk_rtl.f:' \
		-e '/^-f rtl\/trk_checkers\.f$$/d' \
		-e 's:^dv/tb/trk/tb_trk_monitors\.sv$$:$(GATES_TRK_DIR)/tb_trk_monitors.sv\ndv/tb/trk/tb_trk_gates.sv:' dv/tb/tb_trk.f; \
		printf '%s\n' $(ASAP7_CELL_MODELS); } > $(GATES_TRK_LIST)
	@grep -q '^module sacq_trk_netlist(' $(GATES_TRK_DIR)/sacq_trk_netlist.v && ! grep -q '^module sacq_trk(' $(GATES_TRK_DIR)/sacq_trk_netlist.v && \
		grep -q '^module sacq_trk_rtl (' $(GATES_TRK_DIR)/sacq_trk_rtl.v && \
		grep -q '^bind sacq_trk_rtl ' $(GATES_TRK_DIR)/tb_trk_monitors.sv && ! grep -q '^bind sacq_trk ' $(GATES_TRK_DIR)/tb_trk_monitors.sv && \
		grep -qxF '$(GATES_TRK_DIR)/sacq_trk_rtl.v' $(GATES_TRK_DIR)/sacq_trk_rtl.f && ! grep -q '^rtl/trk/sacq_trk\.v' $(GATES_TRK_DIR)/sacq_trk_rtl.f && \
		grep -qxF dv/tb/trk/tb_trk_gates.sv $(GATES_TRK_LIST) && grep -qxF '$(GATES_TRK_DIR)/tb_trk_monitors.sv' $(GATES_TRK_LIST) && \
		! grep -q '^-f rtl/sacq_trk\.f\|^-f rtl/trk_checkers\|^dv/tb/trk/tb_trk_monitors\.sv' $(GATES_TRK_LIST) || \
		{ echo "pnr: dv/tb/tb_trk.f, rtl/sacq_trk.f or the tracking monitors changed shape, $(GATES_TRK_LIST) is not a netlist testbench" >&2; exit 1; }
	@$(MAKE) pnr-gates-runs GATES_BUILD=sacq_trk

# the runs of one build, each in its own folder
pnr-gates-runs: FORCE
	@failed=""; for run in $(gates_runs_$(GATES_BUILD)); do \
		$(MAKE) pnr-gates-run GATES_RUN=$$run || failed="$$failed $$run"; done; \
	[[ -z "$$failed" ]] || { echo "pnr gates: failed:$$failed" >&2; exit 1; }

# one run of GATES_RUNS, after the file list of its build has been made
pnr-gates-run: FORCE
	@[[ " $(GATES_RUNS) " == *" $(GATES_RUN) "* ]] || { echo "pnr gates: GATES_RUN must be one of: $(GATES_RUNS)" >&2; exit 1; }
	@start=$$SECONDS; status=0; $(MAKE) sim SIM=fourstate $(call gates_sim_$(gates_build_$(GATES_RUN)),$(GATES_RUN)) \
		SIM_OUT=$(GATES_DIR)/$(GATES_RUN) SEED=$(gates_seed_$(GATES_RUN)) POPPY_OPTIONS="$(GATES_POPPY_OPTIONS)" \
		PLUSARGS="$(gates_args_$(GATES_RUN))" || status=$$?; \
	echo "pnr gates $(GATES_RUN): $$((SECONDS - start)) s, exit status $$status"; \
	[[ $$status == 0 ]]
	@for pattern in '$(gates_pass_$(GATES_RUN))' '$(gates_more_$(GATES_RUN))' '$(gates_known_$(gates_build_$(GATES_RUN)))'; do \
		[[ -z "$$pattern" ]] || grep -qE "$$pattern" $(GATES_DIR)/$(GATES_RUN)/sim.log || \
		{ echo "pnr gates $(GATES_RUN): no line that matches '$$pattern'" >&2; exit 1; }; done

# tools
flow-tools-check:
	@for tool in $(GATESYN) $(POPPY) $(LAYPNR) $(EQCHECK); do \
		command -v $$tool > /dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; done
	@$(GATESYN) --version
	@$(POPPY) --version
	@$(LAYPNR) -version
	@$(EQCHECK) --version

.PHONY: elab-one synth-one flow-tools-check sim-build-fourstate sim-fourstate pnr-flow-check pnr-gates pnr-gates-runs pnr-gates-run
