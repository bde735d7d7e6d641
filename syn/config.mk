export PLATFORM    = asap7
export DESIGN_NAME = ag_top

# The flow's rule for the Yosys netlist names two targets (the netlist and its SDC), so a parallel make runs
# two Yosys processes on the same files, and one reads the memory report while the other rewrites it. The flow
# is run serially for that reason. Yosys and OpenROAD take their threads from NUM_CORES.
.NOTPARALLEL:

AG_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# SOURCES
# The file list is the shipped build, so a unit added to rtl/ag_top.f is picked up here.
export VERILOG_FILES        = $(addprefix $(AG_ROOT)/,$(shell grep -E '\.sv$$' $(AG_ROOT)/rtl/ag_top.f))
export VERILOG_INCLUDE_DIRS = $(AG_ROOT)/rtl
export SDC_FILE             = $(AG_ROOT)/syn/constraint.sdc

# ABC can hang on a long temporary path where TERM is unset.
export TMPDIR = /tmp

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1

# Every module keeps its boundary, so the statistics give each unit's own cells and area.
export SYNTH_MINIMUM_KEEP_SIZE = 0
export ADDER_MAP_FILE     =

# RAM MACROS
# The wrappers tile these by parameter, so any count of either macro maps without a change here.
AG_MACROS = fakeram7_128x64 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach m,$(AG_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(AG_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
export MACRO_PLACE_HALO = 2 2
