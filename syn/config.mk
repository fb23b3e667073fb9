BDL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# SELECTION
BDL_UNIT ?= bdl_top
BDL_VARIANT ?= corrector
BDL_FILELIST ?= $(BDL_ROOT)/rtl/bdl_$(BDL_VARIANT).f
BDL_PARAMS ?=

# DESIGN
export PLATFORM = asap7
export DESIGN_NAME = $(BDL_UNIT)
export DESIGN_NICKNAME = $(BDL_UNIT)_$(BDL_VARIANT)

# List entries may be relative to the repository or to the list itself.
# Simulation models of hard macros under sim/ are left to the macros.
BDL_SOURCES = $(filter-out sim/%,$(filter %.sv %.v,$(shell cat $(BDL_FILELIST))))
bdl_source = $(firstword $(wildcard $(BDL_ROOT)/$(1) $(dir $(BDL_FILELIST))$(1)) $(1))

export VERILOG_FILES = $(foreach file,$(BDL_SOURCES),$(call bdl_source,$(file)))
export SDC_FILE = $(BDL_ROOT)/syn/constraint.sdc

# Pairs of name and value. Units without a parameter ignore it.
export VERILOG_TOP_PARAMS = $(BDL_PARAMS)

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Keep every module of the full design as its own level so that cells can be
# counted per unit. Units laid out alone are flattened for better results.
ifeq ($(BDL_UNIT),bdl_top)
  export SYNTH_HIERARCHICAL = 1
  export SYNTH_MINIMUM_KEEP_SIZE = 0
endif

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# The snapshot buffer holds four fakeram7_256x256 macros. They come with an
# abstract and timing but no layout, so their GDS cells are allowed empty.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# TIMING REPAIR
# Hold is repaired to 20 ps at every corner. Without it the write data into
# the RAM macros ended 11 ps short at the fast corner after detailed routing.
# In bdl_snap detailed routing takes more than 30 ps back on those paths
# (trim-only ended at -12.5 ps from +20.1 ps after global routing), so its
# margin is 60 ps.
BDL_HOLD_MARGIN_bdl_snap = 60

export HOLD_SLACK_MARGIN = $(or $(BDL_HOLD_MARGIN_$(BDL_UNIT)),20)
export PRE_CTS_TCL = $(BDL_ROOT)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BDL_ROOT)/syn/repair.tcl

# FLOORPLAN AND PLACEMENT
# Units with many ports run out of pin slots on a 40 % core, so their core is
# sized for the pins instead. bdl_reset_sync needs room for one power strap.
# The solver engines left thousands of violations after two passes of detailed
# routing on a 40 % core, and the moments have as many ports.
BDL_UTILIZATION_bdl_egress = 20
BDL_UTILIZATION_bdl_loop_solver_engines = 30
BDL_UTILIZATION_bdl_loop_solver_moments = 30
BDL_UTILIZATION_bdl_regs = 30
BDL_UTILIZATION_bdl_reset_sync = 2

export CORE_UTILIZATION ?= $(or $(BDL_UTILIZATION_$(BDL_UNIT)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
