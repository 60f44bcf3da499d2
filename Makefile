# Bideford-LBIST build targets

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

# Tools
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON ?= $(if $(wildcard .venv/bin/python),.venv/bin/python,python3)

BUILD_DIR ?= build
TOP := bdf_lbist_top
BUILDS := small large
LINT_CONFIG := rtl/lint/bdf_lint.vlt

# Verilog-2005 keywords in .v files, SystemVerilog in checkers
VERILATOR_LINT_FLAGS := --lint-only -Wall +1364-2005ext+v --top-module $(TOP)
SLANG_FLAGS := -Wextra -Werror --top $(TOP) \
	--map-keyword-version 1364-2005+$(CURDIR)/rtl/.../*.v
ELAB_READ_FLAGS := --top $(TOP) --ignore-assertions

# Files taken from elsewhere keep their own layout
VERILOG_FILES = $(shell find rtl dv -type f \( -name '*.v' -o -name '*.sv' -o -name '*.vh' \) \
	-not -path '*/fixtures/*' | sort)

export TMPDIR := /tmp
export BDF_BUILD_DIR := $(abspath $(BUILD_DIR))

# Compile cache of the Verilator C++, in the build folder, off with BDF_CCACHE=0
export CCACHE_DIR ?= $(BDF_BUILD_DIR)/ccache
CCACHE := $(if $(filter 0,$(BDF_CCACHE)),,$(shell command -v ccache))
CACHE_ZERO = [ -z "$(CCACHE)" ] || $(CCACHE) --zero-stats >/dev/null
CACHE_STATS = [ -z "$(CCACHE)" ] || $(CCACHE) --print-stats | awk -F '\t' \
	'/^(direct|preprocessed)_cache_hit\t/ {hits += $$2} /^cache_miss\t/ {misses = $$2} \
	END {printf "$@: compile cache %d hits, %d misses\n", hits, misses}'

# Parallel jobs of test, formal and mutants, one per core that make may use
JOBS ?= $(shell nproc)
TEST_JOBS ?= $(JOBS)
FORMAL_JOBS ?= $(JOBS)
MUTANT_JOBS ?= $(JOBS)
MUTANT_PROOF_JOBS ?= $(JOBS)

# pytest-xdist workers, each taking its next group of tests when it runs out
PYTEST_JOBS = $(if $(filter 0,$(TEST_JOBS)),,-n $(TEST_JOBS) --dist loadgroup --no-loadscope-reorder)

.PHONY: ci lint elab test regress synth format format-check
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

# Run in order, also under make -j
ci:
	$(MAKE) --no-print-directory lint
	$(MAKE) --no-print-directory elab
	$(MAKE) --no-print-directory test
	$(MAKE) --no-print-directory coverage
	$(MAKE) --no-print-directory formal
	$(MAKE) --no-print-directory mutants

lint: $(addprefix lint-,$(BUILDS)) lint-collar

# Collar at the ends of its parameter ranges
COLLAR_SMALLEST := -GBUS_ADDR_WIDTH=4 -GADDR_WIDTH=4 -GDATA_WIDTH=4 -GCOL_MUX=1 \
	-GREAD_LATENCY=1 -GSPARE_ROWS=0 -GSPARE_COLS=0
COLLAR_LARGEST := -GBUS_ADDR_WIDTH=16 -GADDR_WIDTH=16 -GDATA_WIDTH=128 -GCOL_MUX=8 \
	-GREAD_LATENCY=2 -GSPARE_ROWS=4 -GSPARE_COLS=2

.PHONY: lint-collar

lint-collar:
	@echo "lint: collar at its smallest and largest configuration, verilator and slang"
	$(VERILATOR) --lint-only -Wall +1364-2005ext+v --top-module bdf_mbist_collar $(LINT_CONFIG) \
		$(COLLAR_SMALLEST) -f rtl/bdf_mbist_collar.f
	$(VERILATOR) --lint-only -Wall +1364-2005ext+v --top-module bdf_mbist_collar $(LINT_CONFIG) \
		$(COLLAR_LARGEST) -f rtl/bdf_mbist_collar.f
	$(SLANG) -Wextra -Werror --top bdf_mbist_collar \
		--map-keyword-version 1364-2005+$(CURDIR)/rtl/.../*.v $(COLLAR_SMALLEST) -f rtl/bdf_mbist_collar.f
	$(SLANG) -Wextra -Werror --top bdf_mbist_collar \
		--map-keyword-version 1364-2005+$(CURDIR)/rtl/.../*.v $(COLLAR_LARGEST) -f rtl/bdf_mbist_collar.f

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: $* build, verilator"
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) $(LINT_CONFIG) -f rtl/bdf_lbist_$*.f
	@echo "lint: $* build, slang"
	$(SLANG) $(SLANG_FLAGS) -f rtl/bdf_lbist_$*.f

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "elab: $* build, yosys"
	@mkdir -p $(BUILD_DIR)/elab
	@rm -f $(BUILD_DIR)/elab/$*.log
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log \
		-p 'read_slang $(ELAB_READ_FLAGS) -f rtl/bdf_lbist_$*.f; script syn/elab.ys'
	$(PYTHON) syn/elab_report.py $(BUILD_DIR)/elab/$*.log

# Tests marked regress run only in make regress
CI_TESTS := -m "not regress"

test:
	@echo "test: pytest over dv without the regress tests on $(TEST_JOBS) workers, build folder $(BDF_BUILD_DIR)"
	@$(CACHE_ZERO)
	$(PYTHON) -m pytest dv $(PYTEST_JOBS) $(CI_TESTS) --durations=60
	@$(CACHE_STATS)

# Whole suite before a release, outside ci
regress:
	@echo "regress: pytest over all of dv on $(TEST_JOBS) workers, build folder $(BDF_BUILD_DIR)"
	$(PYTHON) -m pytest dv $(PYTEST_JOBS) --durations=60

# Merge the coverage that make test wrote, running the tests again only when it is missing
.PHONY: coverage

coverage:
	@echo "coverage: lines, branches and cover points of dv/units and dv/top, build folder $(BDF_BUILD_DIR)"
	$(PYTHON) dv/cover/report.py --check-data || $(PYTHON) -m pytest dv/units dv/top $(PYTEST_JOBS) $(CI_TESTS)
	$(PYTHON) dv/cover/report.py

# OpenROAD flow synthesis and timing of one build, outside ci
# SYNTH_PARAMS replaces top parameters of the build (NAME=VALUE with integer values). The
# run gets a folder named after them, because the flow does not synthesize again when
# only the parameters change.
FLOW_HOME ?= /opt/orfs/flow
SYNTH_BUILD ?= large
SYNTH_PARAMS ?=
SYNTH_NAME = $(SYNTH_BUILD)$(subst =,,$(subst $() ,,$(patsubst %,-%,$(SYNTH_PARAMS))))
SYNTH_DIR = $(abspath $(BUILD_DIR))/syn/$(SYNTH_NAME)
SYNTH_MACROS = $(if $(filter small,$(SYNTH_BUILD)),0,1)
SYNTH_FLOW = $(MAKE) --no-print-directory -C $(SYNTH_DIR) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_DIR) BDF_BUILD=$(SYNTH_BUILD) \
	BDF_SET_PARAMS='$(SYNTH_PARAMS)'

synth:
	@echo "synth: $(SYNTH_BUILD) build, flow synthesis in $(SYNTH_DIR)"
	@mkdir -p $(SYNTH_DIR)
	$(SYNTH_FLOW) synth
	@echo "synth: $(SYNTH_BUILD) build, timing at the slow and fast corners"
	@rm -f $(SYNTH_DIR)/timing/summary.txt
	TIMING_DIR=$(SYNTH_DIR)/timing $(SYNTH_FLOW) run \
		RUN_SCRIPT=$(CURDIR)/syn/synth_timing.tcl RUN_LOG_NAME_STEM=synth_timing
	$(PYTHON) syn/synth_report.py $(SYNTH_DIR)/timing/summary.txt $(SYNTH_BUILD) $(SYNTH_MACROS)

.PHONY: formal formal-faults

formal:
	@echo "formal: SymbiYosys proofs of dv/formal, $(FORMAL_JOBS) at a time, build folder $(BDF_BUILD_DIR)"
	$(PYTHON) dv/formal/run.py -j $(FORMAL_JOBS)

# Deliberate faults that each proof must catch, outside ci
formal-faults:
	@echo "formal-faults: rows of dv/formal/faults.csv, build folder $(BDF_BUILD_DIR)"
	$(PYTHON) dv/formal/run.py --faults -j $(FORMAL_JOBS)

# OpenROAD flow layout of one build, outside ci
PNR_BUILD ?= small
PNR_CORES ?= 4
PNR_DIR = $(abspath $(BUILD_DIR))/pnr/$(PNR_BUILD)
PNR_MACROS = $(if $(filter small,$(PNR_BUILD)),0,1)
PNR_FLOW = $(MAKE) --no-print-directory -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR) BDF_BUILD=$(PNR_BUILD) \
	NUM_CORES=$(PNR_CORES)

.PHONY: pnr gate

pnr:
	@echo "pnr: $(PNR_BUILD) build, flow layout in $(PNR_DIR) on $(PNR_CORES) threads"
	@mkdir -p $(PNR_DIR)
	$(PNR_FLOW) finish
	@echo "pnr: $(PNR_BUILD) build, routed timing at the slow and fast corners"
	@rm -f $(PNR_DIR)/timing/summary.txt $(PNR_DIR)/timing/constraints.sdc
	TIMING_DIR=$(PNR_DIR)/timing $(PNR_FLOW) run \
		RUN_SCRIPT=$(CURDIR)/syn/pnr_timing.tcl RUN_LOG_NAME_STEM=pnr_timing
	$(PYTHON) syn/pnr_report.py $(PNR_DIR) $(PNR_BUILD) $(PNR_MACROS)

# Gate-level simulation of the synthesized small build, outside ci
GATE_DIR = $(abspath $(BUILD_DIR))/syn/small
GATE_NETLIST ?= $(GATE_DIR)/results/ihp-sg13g2/bdf_lbist_small/base/1_2_yosys.v

gate:
	@echo "gate: small build netlist in Icarus, build folder $(BDF_BUILD_DIR)"
	@mkdir -p $(GATE_DIR)
	$(MAKE) --no-print-directory -C $(GATE_DIR) -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(GATE_DIR) BDF_BUILD=small synth
	$(PYTHON) -m dv.gate.gate --netlist $(GATE_NETLIST)

.PHONY: mutants

mutants:
	@echo "mutants: ci rows of dv/mutants/mutants.csv and chosen.csv, build folder $(BDF_BUILD_DIR)"
	@$(CACHE_ZERO)
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS)
	@$(CACHE_STATS)
	$(MAKE) --no-print-directory mutant-proofs

# Equivalence proofs of the equivalent rows, also run by mutants
.PHONY: mutant-proofs

mutant-proofs:
	@echo "mutant-proofs: eqy runs of dv/mutants/proofs/prove.py, build folder $(BDF_BUILD_DIR)"
	$(PYTHON) dv/mutants/proofs/prove.py -j $(MUTANT_PROOF_JOBS)

format:
	$(VERIBLE_FORMAT) --inplace --failsafe_success=false $(VERILOG_FILES)

format-check:
	$(VERIBLE_FORMAT) --inplace --verify --failsafe_success=false $(VERILOG_FILES)

# Target measurements on the reference CUT, outside ci
.PHONY: faults toggle testability

# FAULTS_OPTIONS adds configurations or skips steps, for example --programs or --no-rtl
FAULTS_OPTIONS ?=

faults:
	@echo "faults: stuck-at and transition coverage of the reference CUT with top-up patterns, build folder $(BDF_BUILD_DIR)"
	$(PYTHON) -m dv.targets.faults $(FAULTS_OPTIONS)

testability:
	@echo "testability: COP random-pattern testability of the reference CUT, build folder $(BDF_BUILD_DIR)"
	$(PYTHON) -m dv.targets.testability

toggle:
	@echo "toggle: shift toggle of the reference CUT at every fill setting, build folder $(BDF_BUILD_DIR)"
	$(PYTHON) -m dv.targets.toggle

# Top-up encoding of random cubes on the reference configuration, outside ci
.PHONY: encoding

# ENCODING_OPTIONS picks another build or INIT, for example --build small --init 8
ENCODING_OPTIONS ?=

encoding:
	@echo "encoding: 1000 random cubes of 400 care bits, reference configuration unless ENCODING_OPTIONS say otherwise ($(ENCODING_OPTIONS)), build folder $(BDF_BUILD_DIR)"
	$(PYTHON) -m dv.model.encoding --cubes 1000 --care-bits 400 $(ENCODING_OPTIONS)

# Collar synthesis and timing at its largest configuration, outside ci
COLLAR_DIR = $(abspath $(BUILD_DIR))/syn/collar
COLLAR_FLOW = $(MAKE) --no-print-directory -C $(COLLAR_DIR) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/bdf_mbist_collar.mk WORK_HOME=$(COLLAR_DIR)

.PHONY: synth-collar

synth-collar:
	@echo "synth-collar: largest collar, flow synthesis in $(COLLAR_DIR)"
	@mkdir -p $(COLLAR_DIR)
	$(COLLAR_FLOW) synth
	@echo "synth-collar: timing at the slow and fast corners"
	@rm -f $(COLLAR_DIR)/timing/summary.txt
	TIMING_DIR=$(COLLAR_DIR)/timing $(COLLAR_FLOW) run \
		RUN_SCRIPT=$(CURDIR)/syn/collar_timing.tcl RUN_LOG_NAME_STEM=collar_timing
	cat $(COLLAR_DIR)/timing/summary.txt

# Collar layout at its reduced sizes, outside ci
COLLAR_PNR_DIR = $(abspath $(BUILD_DIR))/pnr/collar
COLLAR_PNR_FLOW = $(MAKE) --no-print-directory -C $(COLLAR_PNR_DIR) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/bdf_mbist_collar.mk WORK_HOME=$(COLLAR_PNR_DIR) \
	BDF_COLLAR=reduced NUM_CORES=$(PNR_CORES)

.PHONY: pnr-collar

pnr-collar:
	@echo "pnr-collar: reduced collar, flow layout in $(COLLAR_PNR_DIR) on $(PNR_CORES) threads"
	@mkdir -p $(COLLAR_PNR_DIR)
	$(COLLAR_PNR_FLOW) finish
	@echo "pnr-collar: routed timing at the slow and fast corners"
	@rm -f $(COLLAR_PNR_DIR)/timing/summary.txt $(COLLAR_PNR_DIR)/timing/constraints.sdc
	TIMING_DIR=$(COLLAR_PNR_DIR)/timing PNR_TIMING_CLOCKS=clk $(COLLAR_PNR_FLOW) run \
		RUN_SCRIPT=$(CURDIR)/syn/pnr_timing.tcl RUN_LOG_NAME_STEM=pnr_timing
	$(PYTHON) syn/pnr_report.py --collar $(COLLAR_PNR_DIR) reduced 0
