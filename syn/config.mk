# OpenROAD flow configuration of aqf_ftl_d and aqf_ftl_c, shared by make synth and make pnr

SYN_HOME  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_HOME := $(patsubst %/,%,$(dir $(SYN_HOME)))

export PLATFORM         = asap7
# SYN_VARIANT picks the build, d or c. A unit can be synthesized alone as
# the top, with SYN_TOP=aqf_intake for example, at the same geometry, flow
# settings and constraints.
SYN_VARIANT ?= d
SYN_TOP ?= aqf_ftl_$(SYN_VARIANT)
export DESIGN_NAME      = $(SYN_TOP)
export DESIGN_NICKNAME  = aqf_ftl_$(SYN_VARIANT)

# Sources, in the order of the file list
RTL_FILELIST := $(REPO_HOME)/rtl/aqf_ftl_$(SYN_VARIANT).f

RTL_WORDS := $(shell cat $(RTL_FILELIST))
export VERILOG_FILES        = $(addprefix $(REPO_HOME)/,$(filter-out +incdir+% +define+%,$(RTL_WORDS)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(REPO_HOME)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(RTL_WORDS))))
export SDC_FILE             = $(SYN_HOME)/constraints.sdc

# Geometry overrides for a reduced build, for example
# SYN_DEFINES="AQF_CHANNELS=8 AQF_SUPERBLOCKS=1024"
SYN_DEFINES ?=
export VERILOG_DEFINES = $(addprefix -D,$(patsubst +define+%,%,$(filter +define+%,$(RTL_WORDS))) $(SYN_DEFINES))

export SYNTH_HDL_FRONTEND = slang
# FSM extraction ran for over 12 minutes at full size without finishing, so
# state registers keep their RTL encoding.
export SYNTH_ARGS         = -noabc -nofsm

# The flow maps to cells with ABC after the flops, whatever SYNTH_ARGS says.
# On the flat full-size netlist (about 3.1 million generic gates) ABC ran for
# over 20 minutes without finishing, so every module above
# SYNTH_MINIMUM_KEEP_SIZE keeps its own hierarchy and ABC maps the modules one
# by one.
export SYNTH_HIERARCHICAL ?= 1

# The hazard table keeps its 256-entry LPN arrays of 7,936 bits in flops,
# because every entry is compared at once.
export SYNTH_MEMORY_MAX_BITS = 8192

# Every macro that the RAM wrappers can pick, whatever the geometry
AQF_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
             fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
             fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 \
             fakeram_64x22 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64

MACRO_DIR := $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS = $(foreach macro,$(AQF_MACROS),$(MACRO_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(AQF_MACROS),$(MACRO_DIR)/lib/NLDM/$(macro).lib)

# Corners: slow for setup, fast for hold
export CORNER         = WC
export CORNERS        = WC BC
export WC_LIB_FILES   = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES   = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Adders are left to ABC rather than mapped to the full-adder cells
export ADDER_MAP_FILE :=

# Layout
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
export PLACE_DENSITY    ?= 0.55

# A block with many ports and few cells gets a core large enough for its
# pins on the edges, as TOP:PERCENT
PIN_BOUND_UTILIZATION := aqf_rdroute:15 aqf_core_bufcmd:8 aqf_core_fatal_drop:25 aqf_rst_sync:2 \
                         aqf_map_arb:10
export CORE_UTILIZATION ?= $(or $(patsubst $(SYN_TOP):%,%,$(filter $(SYN_TOP):%,$(PIN_BOUND_UTILIZATION))),40)

# Repair aims 20 ps past zero slack. Without the margin, routing left hold
# at -3.7 ps and removal at -0.7 ps at the fast corner on two small blocks,
# which were repaired at the slow one.
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN  = 20
export PRE_CTS_TCL          = $(SYN_HOME)/buffer_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_HOME)/buffer_limit.tcl
