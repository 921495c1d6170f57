# Juneau-LPM layout in ASAP7 at reduced sizes, one unit at a time

# unit
# The whole block is over the flow's reach, so each unit is laid out on its
# own. UNIT names it (jl_req, jl_idx, jl_bf, jl_prb, jl_rob, jl_upd, jl_csr).
ifeq ($(strip $(UNIT)),)
$(error UNIT is not set)
endif
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SDC_FILE = $(dir $(DESIGN_CONFIG))jl.sdc

# reduced sizes
# The layout keeps every unit and shrinks the tables to 1,024 index entries
# per family (IDX_AW 10), 256 filter words per bank (BF_WORD_AW 8) and 256
# buckets per hash-table bank (HT_BUCKET_AW 8). Every RAM is then still over
# 4,096 bits and is built from fakeram7_256x32 macros. A unit takes those of
# these parameters that it has. The full-size design is synthesized and timed
# on its own.
export VERILOG_TOP_PARAMS = IDX_AW 10 BF_WORD_AW 8 HT_BUCKET_AW 8

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
  $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# The filter stage's answer, pick and release paths run between its 32 banks
# and the reassembly in one cycle, so its wires set its clock. A denser die
# (408 um wide rather than 465 um) took 180 ps off its worst path at WC on
# the same netlist, and a denser one still (374 um) lost 28 ps of that again.
ifeq ($(UNIT),jl_bf)
export CORE_UTILIZATION = 52
export PLACE_DENSITY = 0.62
endif

# pins
# Units have thousands of port bits (jl_csr 6,824, jl_req 9,131), more than
# the edge of a die sized by its cells offers on M4 and M5 at every second
# track, so pins take every track on two layers each way.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# reset timing
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))reset_timing.tcl

# port timing
# Once the tree is built, the ports are timed against the clock at a register
# of the unit, because the sending and receiving units hang on the same tree
# at the top level. The hook then does the repair of the clock tree step.
# Against the ideal clock, jl_prb's 7,000 port bits took 30,000 hold buffers
# at that step and still failed.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))port_timing.tcl
