# Juneau-LPM checks, synthesis and layout

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := check

TOP := jl_top
RTL_LIST := rtl/jl.f
SVA_LIST := rtl/jl_sva.f
TB_LIST := dv/tb/tb.f
BUILD := build
PYTHON ?= python3
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 1800
UNITS := jl_req jl_idx jl_bf jl_prb jl_rob jl_upd jl_csr
MUTANT_UNITS ?=

# ASAP7 slow corner, cell libraries ahead of the RAM macros
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
LIBERTY_FILES = $(foreach group,AO INVBUF OA SEQ SIMPLE,\
  $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*)) \
  $(wildcard $(ASAP7_LIB_DIR)/fakeram7_*.lib)
DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SDC := syn/jl_top.sdc
PNR_CONFIG := syn/config.mk
PNR_PARAMS := $(shell awk '$$1 == "export" && $$2 == "VERILOG_TOP_PARAMS" \
  { for (i = 4; i < NF; i += 2) printf "%s=%s ", $$i, $$(i + 1) }' $(PNR_CONFIG))
PNR_DIR = $(BUILD)/pnr

include tools/tools.mk

.PHONY: check lint elab test perf flow-home synth pnr mutants mutants-draw coverage formal tool-versions clean

check: lint elab test

# lint
LINT_WAIVERS := $(wildcard rtl/*.vlt)

lint:
	mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_LIST) --top-module $(TOP) \
	  2>&1 | tee $(BUILD)/lint/verilator.log
	slang -Werror -Wextra --error-limit 0 -f $(RTL_LIST) --top $(TOP) \
	  2>&1 | tee $(BUILD)/lint/slang.log
	slang -Werror -Wextra --error-limit 0 -f $(RTL_LIST) -f $(SVA_LIST) --top $(TOP) \
	  2>&1 | tee $(BUILD)/lint/slang_sva.log

# elaboration check
elab:
	mkdir -p $(BUILD)/elab
	$(ELAB_CMD) 2>&1 | tee $(BUILD)/elab/elab.log

# tests
test:
	mkdir -p $(BUILD)/test
	$(PYTHON) scripts/run_tests.py --out $(BUILD)/test --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --unit-cmd '$(SIM_UNIT_CMD)' --top-cmd '$(SIM_TOP_CMD)' --random-start '$(SIM_RANDOM_START)'

# synthesis settings, read by the synthesis script
export SYNTH_TOP = $(TOP)
export SYNTH_FILES = $(RTL_LIST)
export SYNTH_DEFINES = JL_RAM_MACROS
export SYNTH_LIBS = $(strip $(LIBERTY_FILES))
export SYNTH_DONT_USE = $(DONT_USE_CELLS)
export SYNTH_SDC = $(SDC)
export SYNTH_THREADS = $(JOBS)

flow-home:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	@test -d "$(ASAP7_LIB_DIR)" || { echo "no ASAP7 libraries under FLOW_HOME" >&2; exit 1; }

# performance targets at full size, outside CI
PERF_TIMEOUT ?= 36000

perf:
	mkdir -p $(BUILD)/perf
	$(PYTHON) scripts/run_tests.py --out $(BUILD)/perf --jobs $(JOBS) --timeout $(PERF_TIMEOUT) \
	  --lists dv/tests/testlist_perf_full.txt --no-unit \
	  --unit-cmd '$(SIM_UNIT_CMD)' --top-cmd '$(SIM_TOP_CMD)' --random-start '$(SIM_RANDOM_START)'

# synthesis at full size
synth: export SYNTH_UNITS = $(UNITS)
synth: export SYNTH_OUT = $(BUILD)/synth
synth: flow-home
	mkdir -p $(BUILD)/synth
	$(SYNTH_CMD) 2>&1 | tee $(BUILD)/synth/synth.log

# layout at reduced sizes, then equivalence of the routed netlist
RTL_FILES := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(RTL_LIST))

$(PNR_DIR)/synth/$(TOP).v: export SYNTH_PARAMS = $(PNR_PARAMS)
$(PNR_DIR)/synth/$(TOP).v: export SYNTH_OUT = $(PNR_DIR)/synth
$(PNR_DIR)/synth/$(TOP).v: $(RTL_FILES) $(SDC) $(PNR_CONFIG) | flow-home
	mkdir -p $(PNR_DIR)/synth
	$(SYNTH_CMD) 2>&1 | tee $(PNR_DIR)/synth/synth.log

pnr: $(PNR_DIR)/synth/$(TOP).v
	$(PNR_FLOW_CMD) 2>&1 | tee $(PNR_DIR)/flow.log
	$(PNR_SIGNOFF_CMD) 2>&1 | tee $(PNR_DIR)/signoff.log
	$(PNR_LEC_RECIPE)

# mutants
mutants-draw:
	$(PYTHON) scripts/mutants.py draw

mutants:
	$(PYTHON) scripts/mutants.py run --out $(BUILD)/mutants --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --unit-cmd '$(SIM_UNIT_CMD)' --top-cmd '$(SIM_TOP_CMD)' \
	  --unit-build-cmd '$(SIM_UNIT_BUILD_CMD)' --top-build-cmd '$(SIM_TOP_BUILD_CMD)' \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

# formal proofs of the small units
formal:
	bash formal/run.sh

# line, branch and cover point coverage in Verilator
COVERAGE_JOBS ?= 4
COVERAGE_BUILDS ?= 2
COVERAGE_RUNS ?= 6
COVERAGE_PROCESSES ?= 8
COVERAGE_TIMEOUT ?= 900
COVERAGE_LINE_BAR := 90
COVERAGE_BRANCH_BAR := 90
COVERAGE_VERILATOR_FLAGS := -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
  --output-split 20000 --output-split-cfuncs 2000
COVERAGE_CXX_FLAGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

coverage:
	mkdir -p $(BUILD)/coverage
	$(PYTHON) scripts/coverage.py --out $(BUILD)/coverage --jobs $(COVERAGE_JOBS) \
	  --build-parallel $(COVERAGE_BUILDS) --run-parallel $(COVERAGE_RUNS) \
	  --max-processes $(COVERAGE_PROCESSES) --timeout $(COVERAGE_TIMEOUT) \
	  --line-bar $(COVERAGE_LINE_BAR) --branch-bar $(COVERAGE_BRANCH_BAR) \
	  --verilator-flags '$(COVERAGE_VERILATOR_FLAGS)' --cxx-flags '$(COVERAGE_CXX_FLAGS)'

tool-versions:
	$(TOOL_VERSIONS)

clean:
	rm -rf $(addprefix $(BUILD)/,lint elab test synth pnr mutants sim-cache)
