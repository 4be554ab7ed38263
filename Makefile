SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:
.SUFFIXES:
MAKEFLAGS += --no-builtin-rules --no-print-directory

# design
BUILDS := sacq_small sacq_large
TRK_BUILDS := sacq_trk
INCLUDE_DIR := rtl/include
MODEL_LIST := rtl/models/models.f
CHECKER_LIST := rtl/checkers.f
TRK_CHECKER_LIST := rtl/trk_checkers.f
checkers_of = $(if $(filter $(TRK_BUILDS),$(1)),$(TRK_CHECKER_LIST),$(CHECKER_LIST))
WAIVERS := rtl/lint_waivers.vlt
SDC := syn/constraints.sdc
TRK_SDC := syn/constraints_trk.sdc
sdc_of = $(if $(filter $(TRK_BUILDS),$(1)),$(TRK_SDC),$(SDC))

BUILD_DIR := build
NPROC := $(shell nproc)
PYTHON ?= python3
CXX := g++
VERILATOR ?= verilator
SLANG ?= slang

# paths of a file list, without comments
list_paths = $(shell sed -e 's://.*$$::' -e 's:#.*$$::' $(1) 2>/dev/null)

MODEL_FILES := $(call list_paths,$(MODEL_LIST))
MACROS := $(shell sed -n 's/^[[:space:]]*module[[:space:]]\{1,\}\([A-Za-z_][A-Za-z0-9_]*\).*/\1/p' $(MODEL_FILES) /dev/null)

.PHONY: help lint elab test synth sim sim-build sim-check sim-verilator sim-build-verilator coverage formal mutants pnr tools-check clean detection thresholds tracking FORCE

help:
	@echo "make lint        Verilator and slang on each build and the checkers"
	@echo "make elab        synthesis reads each build: no latch, loop, undriven or multiply driven net"
	@echo "make test        the tests of dv/tests.list (TESTS='name ...' for some)"
	@echo "make synth       each build synthesized for ASAP7, slack per clock in $(BUILD_DIR)/synth"
	@echo "make pnr         each build and the tracking block placed and routed at both corners and proved against the RTL, in $(BUILD_DIR)/pnr"
	@echo "make detection   200-trial detection and false-alarm runs on the reference model, and the detection bound"
	@echo "make tracking    tracking targets on the tracking model (about 15 minutes)"
	@echo "make thresholds  the fine threshold's reset value from its own noise-only seeds"
	@echo "make throughput  cycles per PRN over a 32-job queue in both builds"
	@echo "make power       clock enables when idle and during a job in both builds"
	@echo "make trk-long    long random and bit runs of the tracking testbench (dv/tests_long.list)"
	@echo "make sim TB=name [SIM=$(subst $(eval) ,|,$(SIMULATORS))] [SEED=n] [RANDINIT=1 DUT=module] [PLUSARGS=..] [WAVES=1] [EXPECT=text]"
	@echo "make sim-build TB=name [SIM=..]"
	@echo "make tools-check the tools the flow needs, with their versions"
	@echo "make clean"

# lint
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --default-language 1800-2017 +1364-2005ext+v -I$(INCLUDE_DIR)
SLANG_LINT := $(SLANG) -q -I$(INCLUDE_DIR) -Wextra -Werror --suppress-warnings rtl/models

lint: $(addprefix lint-verilator-,$(BUILDS) $(TRK_BUILDS)) $(addprefix lint-slang-,$(BUILDS) $(TRK_BUILDS))

lint-verilator-%: FORCE
	@echo "lint: verilator $*"
	$(VERILATOR_LINT) --top-module $* $(WAIVERS) -f $(MODEL_LIST) -f rtl/$*.f
	@echo "lint: verilator $* with checkers"
	$(VERILATOR_LINT) --top-module $* $(WAIVERS) -f $(MODEL_LIST) -f rtl/$*.f -f $(call checkers_of,$*)

lint-slang-%: FORCE
	@echo "lint: slang $*"
	$(SLANG_LINT) --std 1364-2005 --top $* -f $(MODEL_LIST) -f rtl/$*.f
	@echo "lint: slang $* with checkers"
	$(SLANG_LINT) --top $* -f $(MODEL_LIST) -f rtl/$*.f -f $(call checkers_of,$*)

# tests, with the Verilator testbenches built for coverage so that make coverage needs no second run
COVERAGE_DIR ?= $(BUILD_DIR)/coverage

test:
	$(PYTHON) dv/run_tests.py --jobs $(NPROC) --logs $(BUILD_DIR)/tests --coverage $(COVERAGE_DIR) \
		$(foreach name,$(TESTS),'$(name)')

# testbenches
TB ?=
SIM ?= verilator
SEED ?= 1
RANDINIT ?= 0
DUT ?=
TOP ?= $(TB)
PLUSARGS ?=
WAVES ?= 0
EXPECT ?=

SIMULATORS := verilator
TB_LIST = dv/tb/$(TB).f
TB_DPI_LIST = dv/tb/$(TB).dpi
DPI_SRCS = $(if $(wildcard $(TB_DPI_LIST)),$(call list_paths,$(TB_DPI_LIST)))
DPI_HEADERS = $(wildcard dv/model/*.h dv/model/*.hpp dv/harness/*.h dv/harness/*.hpp)
CXX_INCLUDES := -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/harness
DPI_CXXFLAGS := -O2 $(CXX_INCLUDES)
DPI_LIB = $(BUILD_DIR)/dpi/$(TB)/dpi.so
SIM_OUT = $(BUILD_DIR)/sim/$(TB)/$(SIM)_s$(SEED)
SIM_PLUSARGS = +out_dir=$(SIM_OUT) $(PLUSARGS)

sim: sim-check sim-$(SIM)
sim-build: sim-check sim-build-$(SIM)

sim-check: FORCE
	@[[ -n "$(TB)" ]] || { echo "sim: name the testbench with TB=" >&2; exit 1; }
	@[[ -f "$(TB_LIST)" ]] || { echo "sim: no file list $(TB_LIST)" >&2; exit 1; }
	@[[ " $(SIMULATORS) " == *" $(SIM) "* ]] || { echo "sim: SIM must be one of: $(SIMULATORS)" >&2; exit 1; }
	@[[ "$(SEED)" =~ ^[1-9][0-9]*$$ ]] || { echo "sim: SEED must be a positive integer" >&2; exit 1; }
	@[[ "$(RANDINIT)" == 0 || -n "$(DUT)" ]] || { echo "sim: RANDINIT=1 needs DUT=module" >&2; exit 1; }
	@for file in $(DPI_SRCS); do [[ -f "$$file" ]] || { echo "sim: $(TB_DPI_LIST) names missing $$file" >&2; exit 1; }; done
	@mkdir -p $(SIM_OUT)

.SECONDEXPANSION:

# the shared object is replaced in one step, so runs in parallel never load half a file
$(BUILD_DIR)/dpi/%/dpi.so: $$(DPI_SRCS) $$(DPI_HEADERS) $$(TB_DPI_LIST)
	@mkdir -p $(@D)
	$(CXX) $(DPI_CXXFLAGS) -shared -fPIC -o $@.$$$$ $(DPI_SRCS) && mv -f $@.$$$$ $@

# Verilator
# the set-up code that runs once (OPT_SLOW) is left unoptimized, because at -O2
# the largest of its files took four times as long to compile
VL_DIR = $(BUILD_DIR)/vl/$(TB)$(if $(filter 1,$(WAVES)),_waves)
VL_OPT := OPT_FAST=-O2 OPT_GLOBAL=-O2
VL_BUILD = $(VERILATOR) --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
	--default-language 1800-2017 +1364-2005ext+v -I$(INCLUDE_DIR) --top-module $(TOP) \
	--Mdir $(VL_DIR) -j $(NPROC) -CFLAGS "$(CXX_INCLUDES)" -MAKEFLAGS "$(VL_OPT)" $(if $(filter 1,$(WAVES)),--trace-fst) \
	-f $(TB_LIST) $(abspath $(DPI_SRCS))
VL_RUN = $(VL_DIR)/V$(TOP) +verilator+seed+$(SEED) +verilator+rand+reset+$(if $(filter 1,$(RANDINIT)),2,0) \
	$(SIM_PLUSARGS)

# builds into one folder wait for each other, and Verilator skips a build whose inputs did not change
sim-build-verilator: sim-check
	@mkdir -p $(VL_DIR)
	@flock $(VL_DIR)/.lock $(VL_BUILD) > $(VL_DIR)/build.log 2>&1 || \
		{ tail -n 60 $(VL_DIR)/build.log; echo "sim: Verilator build of $(TB) failed, see $(VL_DIR)/build.log" >&2; exit 1; }

sim-verilator: sim-build-verilator
	$(call run_sim,$(VL_RUN))

# with EXPECT set, the output of a run must hold that text
run_sim = $(if $(EXPECT),$(1) 2>&1 | tee $(SIM_OUT)/sim.log; grep -qF -- '$(EXPECT)' $(SIM_OUT)/sim.log || \
	{ echo "sim: the output lacks '$(EXPECT)'" >&2; exit 1; },$(1))

# flows
include tools/flow.mk

# layout of each build, its equivalence with the RTL, and the netlists of the
# small build and the tracking block in the simulator; every step runs, and any
# failure fails the target
PNR_BUILDS ?= $(BUILDS) $(TRK_BUILDS)

pnr:
	@failed=""; \
	for build in $(PNR_BUILDS); do \
		$(MAKE) pnr-synth-$$build pnr-layout-$$build || { failed="$$failed layout-$$build"; continue; }; \
		$(MAKE) pnr-eq-$$build || failed="$$failed equivalence-$$build"; \
	done; \
	for build in $(filter $(GATES_BUILDS),$(PNR_BUILDS)); do \
		$(MAKE) pnr-gates-$$build || failed="$$failed gates-$$build"; \
	done; \
	$(PYTHON) syn/check_layout.py $(foreach build,$(PNR_BUILDS),$(call pnr_reports,$(build))) || failed="$$failed criteria"; \
	[[ -z "$$failed" ]] || { echo "pnr: failed:$$failed" >&2; exit 1; }

# coverage builds go to their own folder, apart from the builds of make sim
COVERAGE ?= 0

ifeq ($(COVERAGE),1)
VL_DIR = $(COVERAGE_DIR)/vl/$(TB)
# the split keeps gcc from spending over ten minutes on the transform testbench's coverage set-up
VL_BUILD += --coverage-line --coverage-user --output-split-cfuncs 500
VL_RUN += +verilator+coverage+file+$(COVERAGE_DIR)/data/$(or $(TEST_NAME),sim).$(TB).s$(SEED).$$$$.dat
endif

coverage: test
	$(PYTHON) dv/coverage/run.py --out $(COVERAGE_DIR) --results $(BUILD_DIR)/tests/results.txt

# proofs, then the same properties in both simulators
FORMAL_SIM = $(MAKE) sim TB=tb_formal TB_LIST=dv/formal/tb_formal.f SEED=1 EXPECT="tb_formal: PASSED"

formal:
	$(PYTHON) dv/formal/run.py --jobs $(NPROC) --out $(BUILD_DIR)/formal
	$(FORMAL_SIM) SIM=verilator
	$(FORMAL_SIM) SIM=fourstate

# planted faults, each in a copy of the tree, of the units whose mutants are
# all killed, proved equivalent or waived (rtl/top is never drawn and has
# only reported faults)
MUTANT_UNITS ?= rtl/capture rtl/resampler rtl/fft rtl/spectrum rtl/detector rtl/fine rtl/seq rtl/common rtl/trk \
	rtl/top

# each mutant runs its test on the four-state simulator with one thread
MUTANT_JOBS ?= $(NPROC)

mutants:
	$(PYTHON) dv/mutants/run.py --out $(BUILD_DIR)/mutants --jobs $(MUTANT_JOBS) $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

# detection budget on the reference model
MODEL_TOOL := $(PYTHON) dv/py/sacq_tools.py sacq_model

detection:
	$(PYTHON) dv/run_tests.py --jobs $(NPROC) --logs $(BUILD_DIR)/tests model_detection model_false_alarm \
		model_detection_bound

# tracking targets on the tracking model, seeds 80,000 and up, four processes
# holdmix is listed first so that it starts first, because it alone takes about 11 minutes of one core and the
# other suites about 5 minutes on the four processes
TRK_TRIALS := $(PYTHON) dv/py/sacq_tools.py trk_trials
TRK_SUITES := holdmix:92000 bits:84000 pullin:80000 cn0:85000 track30:81000 track40:82000 code35:83000 loss:86000 noise:87000 lossmix:91000

tracking:
	@mkdir -p $(BUILD_DIR)/tracking
	@status=0; printf '%s\n' $(TRK_SUITES) | xargs -P 4 -I{} sh -c \
		'suite=$${1%%:*}; seed=$${1##*:}; $(TRK_TRIALS) $$suite --seed $$seed --check > $(BUILD_DIR)/tracking/$$suite.log 2>&1' _ {} || status=1; \
		cat $(addprefix $(BUILD_DIR)/tracking/,$(addsuffix .log,$(foreach s,$(TRK_SUITES),$(firstword $(subst :, ,$(s)))))); exit $$status

# cycle counts of the 32-job queue in both builds, too long for make test
.PHONY: throughput power

throughput:
	$(PYTHON) dv/run_tests.py --jobs $(NPROC) --logs $(BUILD_DIR)/tests measure_latency measure_latency_large \
		measure_throughput measure_throughput_large

# clock enables when idle and during a job, both builds
power:
	$(PYTHON) dv/run_tests.py --jobs $(NPROC) --logs $(BUILD_DIR)/tests power_idle power_idle_large power_job power_job_large \
		power_job_m1 power_job_m1_large power_job_m16_large power_job_forced trk_power

# tracking testbench runs too long for make test
.PHONY: trk-long

trk-long:
	$(PYTHON) dv/run_tests.py --list dv/tests_long.list --jobs $(NPROC) --logs $(BUILD_DIR)/tests_long

# the reset value of FINE_THRESHOLD, from seeds that no target uses
thresholds:
	$(MODEL_TOOL) trials --count 400 --noise-only --seed 90000 --quantile 0.98

tools-check: flow-tools-check
	@for tool in $(VERILATOR) verilator_coverage $(SLANG) sby yosys yosys-abc yices-smt2 bitwuzla shuf $(CXX) $(PYTHON) flock; do \
		command -v $$tool > /dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; done
	@$(VERILATOR) --version
	@$(SLANG) --version
	@$(PYTHON) --version

clean:
	rm -rf $(BUILD_DIR)

FORCE:
