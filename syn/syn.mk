# Synthesis and pre-placement timing at the slow corner
#
# The full design is built bottom-up. Every unit of aqf_ftl_core is
# synthesized alone at full size, the top and core glue with the units as
# black boxes, and the netlists are timed together as aqf_ftl_d (or
# aqf_ftl_c with SYN_VARIANT=c).

FLOW_HOME   ?= /opt/orfs/flow
STA         ?= sta
PYTHON      ?= python3
SYN_BUILD   := $(abspath $(or $(BUILD),build))/syn
SYN_CONFIG  := $(abspath syn/config.mk)
SYN_PATHS   ?= 20

# SYN_VARIANT=c builds aqf_ftl_c, whose map engine is aqf_map_nand
SYN_VARIANT ?= d
SYN_DESIGN  := aqf_ftl_$(SYN_VARIANT)
SYN_MAP     := $(if $(filter c,$(SYN_VARIANT)),aqf_map_nand,aqf_map_dram)
SYN_UNITS   := aqf_regs aqf_intake $(SYN_MAP) aqf_rdroute aqf_alloc aqf_blkmgr \
               aqf_diesched aqf_gc aqf_errhdl

# A reduced build (SYN_DEFINES set) keeps its results apart
SYN_PREFIX  := $(if $(SYN_DEFINES),reduced_)
SYN_RESULTS := $(SYN_BUILD)/results/asap7/$(SYN_DESIGN)
SYN_REPORTS := $(SYN_BUILD)/reports/asap7/$(SYN_DESIGN)

# Flow of one variant: $(call syn_flow,TOP,VARIANT)
syn_flow = $(MAKE) --no-print-directory -C $(SYN_BUILD) -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(SYN_CONFIG) SYN_VARIANT=$(SYN_VARIANT) SYN_TOP=$(1) \
           FLOW_VARIANT=$(SYN_PREFIX)$(2) NUM_CORES=1

SYN_GLUE_FLOW := $(call syn_flow,$(SYN_DESIGN),glue) SYNTH_HIERARCHICAL=0 \
                 SYNTH_BLACKBOXES="$(SYN_UNITS)"

# Timing and summary: $(call syn_time,TOP,NAME,NETLISTS,TOP=STATS...)
# OpenSTA turns a module missing from the netlists into a black box with a
# warning only, so that warning fails the run.
define syn_time
	mkdir -p $(SYN_REPORTS)/$(SYN_PREFIX)$(2)
	SYN_LIBS="$$($(call syn_flow,$(1),$(2)) -s print-LIB_FILES | sed 's/^LIB_FILES: //')" \
	  SYN_NETLIST="$(3)" SYN_SDC=$(abspath syn/constraints.sdc) \
	  SYN_TOP=$(1) SYN_PATHS=$(SYN_PATHS) SYN_OUT=$(SYN_REPORTS)/$(SYN_PREFIX)$(2)/timing.rpt \
	  $(STA) -no_init -no_splash -exit syn/sta.tcl > $(SYN_BUILD)/sta_$(SYN_DESIGN)_$(SYN_PREFIX)$(2).log 2>&1 || \
	  { tail -20 $(SYN_BUILD)/sta_$(SYN_DESIGN)_$(SYN_PREFIX)$(2).log; exit 1; }
	! grep "Creating black box" $(SYN_BUILD)/sta_$(SYN_DESIGN)_$(SYN_PREFIX)$(2).log
	$(PYTHON) syn/read_reports.py $(SYN_REPORTS)/$(SYN_PREFIX)$(2)/timing.rpt $(4) \
	  > $(SYN_BUILD)/summary_$(SYN_DESIGN)_$(SYN_PREFIX)$(2).txt
	cat $(SYN_BUILD)/summary_$(SYN_DESIGN)_$(SYN_PREFIX)$(2).txt
endef

.PHONY: synth synth-c synth-units synth-glue synth-time

# ABC writes its temporary files under TMPDIR. Each unit runs on one core,
# so make -j3 runs three at a time. The flow's rule for the netlist names the
# netlist and its SDC as two targets of one recipe, so its synth target runs
# Yosys twice at once under -j. We ask for the netlist alone.
synth-unit-%:
	mkdir -p $(SYN_BUILD)
	TMPDIR=/tmp $(call syn_flow,$*,$*) results/asap7/$(SYN_DESIGN)/$(SYN_PREFIX)$*/1_2_yosys.v
	$(call syn_time,$*,$*,$(SYN_RESULTS)/$(SYN_PREFIX)$*/1_2_yosys.v,$*=$(SYN_REPORTS)/$(SYN_PREFIX)$*/synth_stat.txt)

synth-units: $(addprefix synth-unit-,$(SYN_UNITS))

# The black boxes keep their parameters in the glue netlist, which OpenSTA
# does not read, so they are dropped. Every unit has its default parameters.
# The flow's rule for the netlist is relative to its build folder, and its
# synth target would go on to an OpenROAD database that cannot read the
# parameters either.
synth-glue:
	mkdir -p $(SYN_BUILD)
	TMPDIR=/tmp $(SYN_GLUE_FLOW) results/asap7/$(SYN_DESIGN)/$(SYN_PREFIX)glue/1_2_yosys.v
	perl -0pe 's/^(\s*aqf_\w+) #\(\n.*?\n\s*\) (\\\S+ +\()/$$1 $$2/msg' \
	  $(SYN_RESULTS)/$(SYN_PREFIX)glue/1_2_yosys.v > $(SYN_RESULTS)/$(SYN_PREFIX)glue/$(SYN_DESIGN).v

synth: synth-units synth-glue
	$(MAKE) --no-print-directory synth-time

# Timing of the whole design from the unit and glue netlists already in
# $(SYN_BUILD), without rebuilding any of them
synth-time:
	$(call syn_time,$(SYN_DESIGN),$(SYN_DESIGN),$(SYN_RESULTS)/$(SYN_PREFIX)glue/$(SYN_DESIGN).v \
	  $(foreach unit,$(SYN_UNITS),$(SYN_RESULTS)/$(SYN_PREFIX)$(unit)/1_2_yosys.v),\
	  $(SYN_DESIGN)=$(SYN_REPORTS)/$(SYN_PREFIX)glue/synth_stat.txt \
	  $(foreach unit,$(SYN_UNITS),$(unit)=$(SYN_REPORTS)/$(SYN_PREFIX)$(unit)/synth_stat.txt))

# The same for /C at full size (8 channels of 2 dies)
synth-c:
	$(MAKE) --no-print-directory synth SYN_VARIANT=c
