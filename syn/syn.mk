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
	  > $(SYN_BUILD)/summary_$(SYN_DESIGN)_$(SYN_PREFIX)$(2).txt; \
	  status=$$?; cat $(SYN_BUILD)/summary_$(SYN_DESIGN)_$(SYN_PREFIX)$(2).txt; exit $$status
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

# Layout of one top (SYN_TOP, the whole build by default) at the geometry of
# SYN_DEFINES, through the stock flow to the routed and filled design
SYN_TOP    ?= $(SYN_DESIGN)
PNR_CORES  ?= 3
PNR_NAME   := pnr_$(SYN_PREFIX)$(SYN_TOP)
PNR_FLOW   := $(MAKE) --no-print-directory -C $(SYN_BUILD) -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(SYN_CONFIG) SYN_VARIANT=$(SYN_VARIANT) SYN_TOP=$(SYN_TOP) \
              FLOW_VARIANT=$(PNR_NAME) NUM_CORES=$(PNR_CORES)

PNR_RESULTS := $(SYN_RESULTS)/$(PNR_NAME)
PNR_REPORTS := $(SYN_REPORTS)/$(PNR_NAME)
PNR_LOG     := $(SYN_BUILD)/logs/asap7/$(SYN_DESIGN)/$(PNR_NAME)
PNR_CORNERS := WC BC
OPENROAD    ?= openroad
IVERILOG_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                 $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: pnr pnr-flow pnr-report pnr-timing pnr-gl

# The report steps run on whatever the flow left, and each fails on its own
pnr: pnr-flow
	$(MAKE) --no-print-directory -k pnr-report

pnr-flow:
	mkdir -p $(SYN_BUILD)
	TMPDIR=/tmp $(PNR_FLOW) finish

pnr-report: pnr-timing pnr-gl

# Cells, routed nets and router DRC, then the routed netlist with its
# extracted parasitics at each corner, recovery and removal included
pnr-timing:
	PNR_ODB=$(PNR_RESULTS)/6_final.odb PNR_ROUTE_LOG=$(PNR_LOG)/5_2_route.log \
	  PNR_OUT=$(PNR_REPORTS)/layout.rpt \
	  $(OPENROAD) -no_init -no_splash -exit syn/pnr_check.tcl > $(PNR_LOG)/layout_check.log 2>&1 || \
	  { tail -20 $(PNR_LOG)/layout_check.log; exit 1; }
	set -e; for corner in $(PNR_CORNERS); do \
	  mkdir -p $(PNR_REPORTS)/$$corner; \
	  SYN_LIBS="$$($(PNR_FLOW) -s print-$${corner}_LIB_FILES | sed "s/^$${corner}_LIB_FILES: //")" \
	    SYN_NETLIST=$(PNR_RESULTS)/6_final.v SYN_SPEF=$(PNR_RESULTS)/6_final.spef \
	    SYN_SDC=$(abspath syn/constraints.sdc) SYN_TOP=$(SYN_TOP) SYN_PATHS=$(SYN_PATHS) \
	    SYN_OUT=$(PNR_REPORTS)/$$corner/timing.rpt \
	    $(STA) -no_init -no_splash -exit syn/sta.tcl > $(PNR_LOG)/sta_$$corner.log 2>&1 || \
	    { tail -20 $(PNR_LOG)/sta_$$corner.log; exit 1; }; \
	  if grep "Creating black box" $(PNR_LOG)/sta_$$corner.log; then exit 1; fi; \
	done
	$(PYTHON) syn/read_reports.py --layout $(PNR_REPORTS)/layout.rpt \
	  $(foreach corner,$(PNR_CORNERS),$(corner)=$(PNR_REPORTS)/$(corner)/timing.rpt) \
	  > $(SYN_BUILD)/summary_$(PNR_NAME).txt; \
	  status=$$?; cat $(SYN_BUILD)/summary_$(PNR_NAME).txt; exit $$status

# Reset from X on the routed netlist in Icarus
pnr-gl:
	$(PYTHON) syn/gl_reset.py $(PNR_RESULTS)/6_final.v $(SYN_TOP) $(PNR_RESULTS)/gl_reset \
	  $(IVERILOG_CELLS) $(MACRO_SIM)
