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
MUTANT_IDS ?=

# ASAP7 slow corner, cell libraries ahead of the RAM macros
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
LIBERTY_FILES = $(foreach group,AO INVBUF OA SEQ SIMPLE,\
  $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*)) \
  $(wildcard $(ASAP7_LIB_DIR)/fakeram7_*.lib)
DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SDC := syn/jl.sdc
PNR_CONFIG := syn/config.mk
SIGNOFF_PATHS := syn/signoff_paths.tcl
PNR_PARAMS := $(shell awk '$$1 == "export" && $$2 == "VERILOG_TOP_PARAMS" \
  { for (i = 4; i < NF; i += 2) printf "%s=%s ", $$i, $$(i + 1) }' $(PNR_CONFIG))
PNR_DIR = $(BUILD)/pnr
PNR_CORES ?= 4

include tools/tools.mk

.PHONY: FORCE check lint elab test perf queried-lengths flow-home synth pnr pnr-unit pnr-report gate gate-test gate-reset mutants mutants-draw coverage formal tool-versions clean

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

# queried lengths per lookup of a full-size table, from the table builder
# alone; lookups are drawn as the lookup source draws them but never sent
ROUTE_TABLE ?= public
QUERIED_SEED ?= 1
QUERIED_DIR = $(BUILD)/queried
QUERIED_PLUSARGS = +TABLE=$(ROUTE_TABLE) +TABLE_ONLY +QUERIED_FILE=$(QUERIED_DIR)/$(ROUTE_TABLE).txt
QUERIED_CMD = $(subst {test},t_perf_lookup,$(subst {seed},$(QUERIED_SEED),$(subst {plusargs},$(QUERIED_PLUSARGS),$(SIM_TOP_CMD))))

queried-lengths:
	mkdir -p $(QUERIED_DIR)
	$(QUERIED_CMD) > $(QUERIED_DIR)/$(ROUTE_TABLE).log 2>&1 || { tail -20 $(QUERIED_DIR)/$(ROUTE_TABLE).log; exit 1; }
	grep '^table' $(QUERIED_DIR)/$(ROUTE_TABLE).log
	{ echo '# make queried-lengths ROUTE_TABLE=$(ROUTE_TABLE) QUERIED_SEED=$(QUERIED_SEED)'; \
	  cat $(QUERIED_DIR)/$(ROUTE_TABLE).txt; } > dv/tests/cases/queried_lengths_$(ROUTE_TABLE).txt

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

# layout at reduced sizes, unit by unit, then equivalence of each routed
# netlist with its RTL; UNIT picks one unit, and without it every unit is run
RTL_FILES := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(RTL_LIST))
UNIT ?=
# the longest runs first
PNR_UNITS = $(or $(UNIT),jl_bf jl_prb $(filter-out jl_bf jl_prb,$(UNITS)))
PNR_JOBS ?= 2
PNR_UNIT_DIR = $(PNR_DIR)/$(UNIT)
unit_params = $(foreach param,$(PNR_PARAMS),\
  $(if $(shell grep -w 'parameter *$(firstword $(subst =, ,$(param)))' rtl/$(1).v),$(param)))
PNR_UNIT_PARAMS = $(strip $(call unit_params,$(UNIT)))

pnr: flow-home
	mkdir -p $(PNR_DIR)
	status=0; \
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS)) || status=1; \
	$(PYTHON) scripts/pnr_report.py --dir $(PNR_DIR) $(PNR_UNITS) | tee $(PNR_DIR)/report.txt || status=1; \
	exit $$status

# PNR_JOBS units at a time, each on PNR_CORES cores
pnr-unit-%: flow-home
	$(MAKE) --no-print-directory pnr-unit UNIT=$*

pnr-report:
	$(PYTHON) scripts/pnr_report.py --dir $(PNR_DIR) $(PNR_UNITS) | tee $(PNR_DIR)/report.txt

# one unit: synthesis, the flow, sign-off and equivalence
$(PNR_UNIT_DIR)/synth/$(UNIT).v: export SYNTH_TOP = $(UNIT)
$(PNR_UNIT_DIR)/synth/$(UNIT).v: export SYNTH_PARAMS = $(PNR_UNIT_PARAMS)
$(PNR_UNIT_DIR)/synth/$(UNIT).v: export SYNTH_OUT = $(PNR_UNIT_DIR)/synth
$(PNR_UNIT_DIR)/synth/$(UNIT).v: export SYNTH_UNITS =
$(PNR_UNIT_DIR)/synth/$(UNIT).v: $(RTL_FILES) $(SDC) $(PNR_CONFIG) | flow-home
	@test -n "$(filter $(UNIT),$(UNITS))" || { echo "UNIT must be one of $(UNITS)" >&2; exit 1; }
	rm -rf $(PNR_UNIT_DIR)
	mkdir -p $(PNR_UNIT_DIR)/synth
	printf '%s %s\n' "$$(git log -1 --format=%h -- rtl)" \
	  "$$(git status --porcelain -- rtl | grep -q . && echo modified || echo clean)" \
	  > $(PNR_UNIT_DIR)/rtl_commit.txt
	date +%s > $(PNR_UNIT_DIR)/start_time
	$(SYNTH_CMD) > $(PNR_UNIT_DIR)/synth/synth.log 2>&1 || { tail -20 $(PNR_UNIT_DIR)/synth/synth.log; exit 1; }

# Each step leaves a stamp, so a later call goes on from the first step
# whose inputs changed.
pnr-unit: $(PNR_UNIT_DIR)/flow.done
	status=0; \
	$(MAKE) --no-print-directory $(PNR_UNIT_DIR)/signoff.done || status=1; \
	$(MAKE) --no-print-directory $(PNR_UNIT_DIR)/lec.done || status=1; \
	exit $$status

$(PNR_UNIT_DIR)/flow.done: $(PNR_UNIT_DIR)/synth/$(UNIT).v syn/reset_timing.tcl syn/port_timing.tcl
	rm -f $(PNR_UNIT_DIR)/signoff.done $(PNR_UNIT_DIR)/lec.done
	$(PNR_FLOW_CMD) > $(PNR_UNIT_DIR)/flow.log 2>&1 || { tail -30 $(PNR_UNIT_DIR)/flow.log; exit 1; }
	touch $@

$(PNR_UNIT_DIR)/signoff.done: $(PNR_UNIT_DIR)/flow.done tools/pnr_signoff.tcl $(SIGNOFF_PATHS)
	$(PNR_SIGNOFF_CMD) > $(PNR_UNIT_DIR)/signoff.log 2>&1 || { tail -30 $(PNR_UNIT_DIR)/signoff.log; exit 1; }
	touch $@

$(PNR_UNIT_DIR)/lec.done: $(PNR_UNIT_DIR)/flow.done
	$(PNR_LEC_RECIPE)
	date +%s > $(PNR_UNIT_DIR)/end_time
	touch $@

# gate-level checks of the whole block at the layout's reduced sizes, with
# our own models of the RAM macros (dv/gate), outside the per-landing CI
GATE_DIR = $(BUILD)/gate
GATE_NETLIST = $(GATE_DIR)/jl_top_netlist.v
# The testbench fixes the index at full size (IDX_AW 16) and its expected
# answers assume it. With the layout's 1,024 entries per family prefixes alias
# (3001::/16 reads the entry of 2001::/16), so the netlist keeps the full index
# and takes the layout's filter and hash-table sizes.
GATE_PARAMS = IDX_AW=16 $(filter-out IDX_AW=%,$(PNR_PARAMS))
gate_size = $(patsubst $(1)=%,%,$(filter $(1)=%,$(GATE_PARAMS)))
GATE_DEFINES = JL_TB_BF_WORD_AW=$(call gate_size,BF_WORD_AW) \
  JL_TB_HT_BUCKET_AW=$(call gate_size,HT_BUCKET_AW) \
  JL_GATE_BF_WORD_AW=$(call gate_size,BF_WORD_AW) \
  JL_GATE_HT_BUCKET_AW=$(call gate_size,HT_BUCKET_AW)
GATE_RAM_MODELS := $(wildcard dv/gate/fakeram7_*.v)
GATE_SMOKE_SEED ?= 2
GATE_SMOKE_ARGS ?= +SKIP_CNT +RSP_STALL=0

$(GATE_DIR)/synth/$(TOP).v: export SYNTH_PARAMS = $(GATE_PARAMS)
$(GATE_DIR)/synth/$(TOP).v: export SYNTH_OUT = $(GATE_DIR)/synth
$(GATE_DIR)/synth/$(TOP).v: export SYNTH_UNITS =
$(GATE_DIR)/synth/$(TOP).v: $(RTL_FILES) $(SDC) $(GATE_DIR)/params.txt | flow-home
	mkdir -p $(GATE_DIR)/synth
	printf '%s %s\n' "$$(git log -1 --format=%h -- rtl)" \
	  "$$(git status --porcelain -- rtl | grep -q . && echo modified || echo clean)" \
	  > $(GATE_DIR)/rtl_commit.txt
	$(SYNTH_CMD) > $(GATE_DIR)/synth/synth.log 2>&1 || { tail -20 $(GATE_DIR)/synth/synth.log; exit 1; }

# sizes of the netlist, rewritten only when they change
$(GATE_DIR)/params.txt: FORCE
	mkdir -p $(GATE_DIR)
	echo '$(GATE_PARAMS)' | cmp -s - $@ || echo '$(GATE_PARAMS)' > $@

FORCE:

# the testbench instantiates jl_top with parameters, so the netlist is renamed
# and dv/gate/jl_gate_top.sv stands in for it
$(GATE_NETLIST): $(GATE_DIR)/synth/$(TOP).v
	sed 's/^module $(TOP) *(/module $(TOP)_netlist (/' $< > $@
	grep -q '^module $(TOP)_netlist (' $@

gate-test: $(GATE_NETLIST)
	$(GATE_TEST_CMD) > $(GATE_DIR)/t_smoke.log 2>&1 || { tail -20 $(GATE_DIR)/t_smoke.log; exit 1; }
	tail -3 $(GATE_DIR)/t_smoke.log
	grep -q 'TEST PASSED' $(GATE_DIR)/t_smoke.log
	grep -Eq '^gate outputs: [1-9][0-9]* cycles checked, 0 unknown$$' $(GATE_DIR)/t_smoke.log

gate-reset: $(GATE_NETLIST)
	$(GATE_RESET_CMD) > $(GATE_DIR)/reset.log 2>&1 || { tail -20 $(GATE_DIR)/reset.log; exit 1; }
	tail -3 $(GATE_DIR)/reset.log
	grep -q '^PASS: ' $(GATE_DIR)/reset.log

gate: gate-test gate-reset

# mutants
mutants-draw:
	$(PYTHON) scripts/mutants.py draw

# every row's old text must be on its line before anything runs
mutants:
	$(PYTHON) scripts/mutants.py check
	$(PYTHON) scripts/mutants.py run --out $(BUILD)/mutants --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --unit-cmd '$(SIM_UNIT_CMD)' --top-cmd '$(SIM_TOP_CMD)' \
	  --unit-build-cmd '$(SIM_UNIT_BUILD_CMD)' --top-build-cmd '$(SIM_TOP_BUILD_CMD)' \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

# formal proofs of the small units
formal:
	bash formal/run.sh

# line, branch and cover point coverage in Verilator
COVERAGE_JOBS ?= $(JOBS)
COVERAGE_PROCESSES ?= $(JOBS)
COVERAGE_TIMEOUT ?= 1800
COVERAGE_LINE_BAR := 90
COVERAGE_BRANCH_BAR := 90
COVERAGE_TOP_DEFINES := +define+JL_TB_COVERAGE_TESTS
COVERAGE_VERILATOR_FLAGS := -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
  --output-split 20000 --output-split-cfuncs 2000
COVERAGE_CXX_FLAGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

coverage:
	mkdir -p $(BUILD)/coverage
	$(PYTHON) scripts/coverage.py --out $(BUILD)/coverage --jobs $(COVERAGE_JOBS) \
	  --processes $(COVERAGE_PROCESSES) --timeout $(COVERAGE_TIMEOUT) \
	  --line-bar $(COVERAGE_LINE_BAR) --branch-bar $(COVERAGE_BRANCH_BAR) \
	  --top-defines '$(COVERAGE_TOP_DEFINES)' \
	  --verilator-flags '$(COVERAGE_VERILATOR_FLAGS)' --cxx-flags '$(COVERAGE_CXX_FLAGS)'

tool-versions:
	$(TOOL_VERSIONS)

clean:
	rm -rf $(addprefix $(BUILD)/,lint elab test synth pnr gate mutants sim-cache)
