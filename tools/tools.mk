# Command lines of the simulator (poppy), synthesis (gatesyn), the router
# (laypnr) and the equivalence checker (eqcheck)

SIM := poppy
SYN := gatesyn
LEC := eqcheck
PNR_EXE = $(shell command -v laypnr)

SIM_CACHE ?= $(abspath $(BUILD))/sim-cache

# tool versions
TOOL_VERSIONS = $(SIM) --version; $(SYN) --version; laypnr -version; $(LEC) --version

# simulation
# The test and mutant runners fill in the fields in braces. Builds go through
# one cache, so every test after the first of a file list starts at once.
SIM_UNIT_CMD = $(SIM) sim --cache $(SIM_CACHE) -f {files} --top tb --seed 1
SIM_TOP_CMD = $(SIM) sim --cache $(SIM_CACHE) -f $(RTL_LIST) -f $(SVA_LIST) -f $(TB_LIST) \
  --top tb --seed {seed} +TEST={test} {plusargs}
# random start state of every register and RAM in the design
SIM_RANDOM_START = --two-state=random:{seed} --two-state-module $(TOP)
SIM_UNIT_BUILD_CMD = $(SIM) elab -f {files} --top tb
SIM_TOP_BUILD_CMD = $(SIM) elab -f $(RTL_LIST) -f $(SVA_LIST) -f $(TB_LIST) --top tb

# gate-level simulation of the synthesized block, with the kit's cell models
# (no timing) and our own RAM models
GATE_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM_FILES = -nospecify $(addprefix -v ,$(GATE_CELL_MODELS)) $(GATE_RAM_MODELS) $(GATE_NETLIST) \
  $(addprefix +define+,$(GATE_DEFINES))
# The testbench checks its formats against the RTL's hash and ECC modules,
# which come from rtl/ as a library.
GATE_TEST_CMD = $(SIM) sim --cache $(SIM_CACHE) $(GATE_SIM_FILES) -y rtl +libext+.v \
  dv/gate/jl_gate_top.sv -f $(TB_LIST) \
  --top tb --seed $(GATE_SMOKE_SEED) +TEST=t_smoke $(GATE_SMOKE_ARGS)
GATE_RESET_CMD = $(SIM) sim --cache $(SIM_CACHE) $(GATE_SIM_FILES) dv/gate/jl_gate_reset_tb.sv \
  --top jl_gate_reset_tb --seed 1

# elaboration check
ELAB_CMD = $(SYN) lint --top $(TOP) --rules chip --no-latches -f $(RTL_LIST)

# synthesis
# The first library sets the time unit, so the cell libraries (ps) go ahead
# of the RAM macros (ns). Under a run record an SDC line that fails stops the
# run, where it would otherwise only warn.
SYNTH_CMD = $(SYN) --run-record $(SYNTH_OUT)/synth.run.json tools/synth.tcl

# place and route of one unit through the stock flow
# Our own make variables must not reach the flow's make, so MAKEFLAGS is
# cleared and the unit is passed on its own. The flow reruns every stage
# unless the copied netlist and constraints are marked old (-o). The sign-off
# step runs under a run record, which passes only when every net is routed,
# the router reports no violation and setup and hold are met at both corners.
PNR_FLOW_RESULTS = $(abspath $(PNR_UNIT_DIR))/results/asap7/$(UNIT)/base
PNR_MAKE = cd $(PNR_UNIT_DIR) && MAKEFLAGS= make -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) UNIT=$(UNIT) OPENROAD_EXE=$(PNR_EXE) \
  NUM_CORES=$(PNR_CORES) SYNTH_NETLIST_FILES=$(abspath $(PNR_UNIT_DIR)/synth/$(UNIT).v)
PNR_FLOW_CMD = ($(PNR_MAKE) finish)
PNR_SIGNOFF_CMD = ($(PNR_MAKE) -o $(PNR_FLOW_RESULTS)/1_2_yosys.v -o $(PNR_FLOW_RESULTS)/1_2_yosys.sdc \
  OR_ARGS="--run-record $(abspath $(PNR_UNIT_DIR))/signoff.json" \
  RUN_SCRIPT=$(abspath tools/pnr_signoff.tcl) SIGNOFF_PATHS_TCL=$(abspath $(SIGNOFF_PATHS)) \
  RUN_LOG_NAME_STEM=7_signoff run)

# equivalence of the routed netlist with the RTL
# The checker refuses inputs in its working folder, so they go one below.
# jl_top needs the control rule off, because it finds no partner in the
# reference for the bits of the reset synchronizer, which the reference keeps
# as one word; the proof then does not look for glitches on the clock and
# reset nets. A unit has no synchronizer and keeps the rule on.
LEC_DIR = $(PNR_UNIT_DIR)/lec
LEC_CONTROL_RULE = $(if $(filter jl_top,$(UNIT)),off,on)
LEC_REF_CMD = $(SYN) ref --top $(UNIT) $(addprefix --lib ,$(LIBERTY_FILES)) \
  $(addprefix -G ,$(PNR_UNIT_PARAMS)) -D JL_RAM_MACROS -f $(RTL_LIST) \
  -o $(LEC_DIR)/in/ref.v --findings $(LEC_DIR)/in/findings.txt

define PNR_LEC_RECIPE
rm -rf $(LEC_DIR)
mkdir -p $(LEC_DIR)/in
cp $(PNR_FLOW_RESULTS)/6_final.v $(LEC_DIR)/in/net.v
cp -r $(PNR_UNIT_DIR)/synth/stages $(LEC_DIR)/in/stages
$(LEC_REF_CMD) > $(LEC_DIR)/ref.log 2>&1
printf '%s\n' \
  "input_paths:" \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/net.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: '$(UNIT)'" \
  "verilog_design2_top: '$(UNIT)'" \
  "liberty_files:" \
  $(foreach lib,$(LIBERTY_FILES),"  - '$(lib)'") \
  "mode: replace" \
  "golden_x: free" \
  "control_rule: $(LEC_CONTROL_RULE)" \
  "coarse_cells: true" \
  "clock: ['clk']" \
  "hints: ['in/stages']" \
  "budget_wall_s: 3600" \
  "report_json: report.json" > $(LEC_DIR)/job.yaml
cd $(LEC_DIR) && status=0 && { $(LEC) --config job.yaml > lec.log 2>&1 || status=$$?; } && echo $$status > exit_code; tail -5 lec.log; exit $$status
endef
