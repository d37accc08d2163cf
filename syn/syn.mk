# Synthesis, timing and layout
#
# make synth builds every unit of aqf_ftl_core alone at full size, repairs
# each netlist as the layout flow would, times it, builds the top and core
# glue with the units as black boxes, and times the whole design from those
# netlists, for both variants. make pnr lays out every block alone, each at
# full size or, past 40,000 cells, at a reduced geometry.

FLOW_HOME   ?= /opt/orfs/flow
STA         ?= sta
OPENROAD    ?= openroad
PYTHON      ?= python3
SYN_BUILD   := $(abspath $(or $(BUILD),build))/syn
SYN_CONFIG  := $(abspath syn/config.mk)
SYN_PATHS   ?= 20
SYN_JOBS    ?= 3

# SYN_VARIANT=c builds aqf_ftl_c, whose map engine is aqf_map_nand
SYN_VARIANT ?= d
SYN_DESIGN  := aqf_ftl_$(SYN_VARIANT)
SYN_UNITS_d := aqf_alloc aqf_intake aqf_map_dram aqf_diesched aqf_gc aqf_blkmgr aqf_regs \
               aqf_errhdl aqf_rdroute
SYN_UNITS_c := $(subst aqf_map_dram,aqf_map_nand,$(SYN_UNITS_d))
SYN_UNITS   := $(SYN_UNITS_$(SYN_VARIANT))

# A reduced build (SYN_DEFINES set) keeps its results apart
SYN_PREFIX  := $(if $(SYN_DEFINES),reduced_)
SYN_RESULTS := $(SYN_BUILD)/results/asap7/$(SYN_DESIGN)
SYN_REPORTS := $(SYN_BUILD)/reports/asap7/$(SYN_DESIGN)

# Flow of one variant: $(call syn_flow,TOP,VARIANT)
syn_flow = $(MAKE) --no-print-directory -C $(SYN_BUILD) -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(SYN_CONFIG) SYN_VARIANT=$(SYN_VARIANT) SYN_TOP=$(1) \
           FLOW_VARIANT=$(SYN_PREFIX)$(2) NUM_CORES=1

# A flow variable as the shell sees it: $(call syn_var,TOP,NAME)
syn_var = $$($(call syn_flow,$(1),$(1)) -s print-$(2) | sed 's/^$(2): //')

SYN_GLUE_FLOW := $(call syn_flow,$(SYN_DESIGN),glue) SYNTH_HIERARCHICAL=0 \
                 SYNTH_BLACKBOXES="$(SYN_UNITS)"

# Timing and summary: $(call syn_time,TOP,NAME,NETLISTS,TOP=STATS...)
# OpenSTA turns a module missing from the netlists into a black box with a
# warning only, so that warning fails the run.
define syn_time
	mkdir -p $(SYN_REPORTS)/$(SYN_PREFIX)$(2)
	SYN_LIBS="$(call syn_var,$(1),LIB_FILES)" \
	  SYN_NETLIST="$(3)" SYN_SDC=$(abspath syn/constraints.sdc) \
	  SYN_TOP=$(1) SYN_PATHS=$(SYN_PATHS) SYN_OUT=$(SYN_REPORTS)/$(SYN_PREFIX)$(2)/timing.rpt \
	  $(STA) -no_init -no_splash -exit syn/sta.tcl > $(SYN_BUILD)/sta_$(SYN_DESIGN)_$(SYN_PREFIX)$(2).log 2>&1 || \
	  { tail -20 $(SYN_BUILD)/sta_$(SYN_DESIGN)_$(SYN_PREFIX)$(2).log; exit 1; }
	! grep "Creating black box" $(SYN_BUILD)/sta_$(SYN_DESIGN)_$(SYN_PREFIX)$(2).log
	$(PYTHON) syn/read_reports.py $(SYN_REPORTS)/$(SYN_PREFIX)$(2)/timing.rpt $(4) \
	  > $(SYN_BUILD)/summary_$(SYN_DESIGN)_$(SYN_PREFIX)$(2).txt; \
	  status=$$?; cat $(SYN_BUILD)/summary_$(SYN_DESIGN)_$(SYN_PREFIX)$(2).txt; exit $$status
endef

# Buffering of ports and long nets and hold repair, as in the flow:
# $(call syn_repair,TOP)
define syn_repair
	SYN_LEFS="$(call syn_var,$(1),TECH_LEF) $(call syn_var,$(1),SC_LEF) $(call syn_var,$(1),ADDITIONAL_LEFS)" \
	  SYN_LIBS="$(call syn_var,$(1),LIB_FILES)" \
	  SYN_DONT_USE="$(call syn_var,$(1),DONT_USE_CELLS)" \
	  SYN_HOLD_MARGIN="$(call syn_var,$(1),HOLD_SLACK_MARGIN)" \
	  SYN_NETLIST=$(SYN_RESULTS)/$(SYN_PREFIX)$(1)/1_2_yosys.v SYN_TOP=$(1) \
	  SYN_SDC=$(abspath syn/constraints.sdc) SYN_OUT=$(SYN_RESULTS)/$(SYN_PREFIX)$(1)/1_3_repaired.v \
	  $(OPENROAD) -no_init -no_splash -exit syn/repair.tcl \
	  > $(SYN_BUILD)/repair_$(SYN_DESIGN)_$(SYN_PREFIX)$(1).log 2>&1 || \
	  { tail -20 $(SYN_BUILD)/repair_$(SYN_DESIGN)_$(SYN_PREFIX)$(1).log; exit 1; }
	grep "^repair:" $(SYN_BUILD)/repair_$(SYN_DESIGN)_$(SYN_PREFIX)$(1).log
endef

.PHONY: synth synth-c synth-units synth-glue synth-time

# ABC writes its temporary files under TMPDIR. The flow's rule for the
# netlist names the netlist and its SDC as two targets of one recipe, so its
# synth target runs Yosys twice at once under -j. We ask for the netlist
# alone.
synth-unit-%:
	mkdir -p $(SYN_BUILD)
	TMPDIR=/tmp $(call syn_flow,$*,$*) results/asap7/$(SYN_DESIGN)/$(SYN_PREFIX)$*/1_2_yosys.v
	$(call syn_repair,$*)
	$(call syn_time,$*,$*,$(SYN_RESULTS)/$(SYN_PREFIX)$*/1_3_repaired.v,$*=$(SYN_REPORTS)/$(SYN_PREFIX)$*/synth_stat.txt)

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

# Timing of the whole design from the glue and repaired unit netlists
# already in $(SYN_BUILD), without rebuilding any of them
synth-time:
	$(call syn_time,$(SYN_DESIGN),$(SYN_DESIGN),$(SYN_RESULTS)/$(SYN_PREFIX)glue/$(SYN_DESIGN).v \
	  $(foreach unit,$(SYN_UNITS),$(SYN_RESULTS)/$(SYN_PREFIX)$(unit)/1_3_repaired.v),\
	  $(SYN_DESIGN)=$(SYN_REPORTS)/$(SYN_PREFIX)glue/synth_stat.txt \
	  $(foreach unit,$(SYN_UNITS),$(unit)=$(SYN_REPORTS)/$(SYN_PREFIX)$(unit)/synth_stat.txt))

# Every unit and glue build of both variants runs as one step of its own,
# SYN_JOBS at a time, the longest first, each with its log in $(SYN_BUILD).
# A failed step does not stop the others, and the run fails at its end.
SYN_STEPS := $(foreach variant,d c,$(addprefix $(variant).,$(SYN_UNITS_$(variant)) glue))

synth:
	mkdir -p $(SYN_BUILD)
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(SYN_JOBS) $(addprefix synth-step-,$(SYN_STEPS)) || status=1; \
	for variant in d c; do \
	  echo "synth: timing of aqf_ftl_$$variant"; \
	  $(MAKE) --no-print-directory synth-time SYN_VARIANT=$$variant || status=1; \
	done; \
	for step in $(SYN_STEPS); do \
	  if [ -e $(SYN_BUILD)/synth_$$step.pass ]; then echo "synth: $$step pass"; \
	  else echo "synth: $$step FAILED (see $(SYN_BUILD)/synth_$$step.log)"; fi; \
	done; \
	exit $$status

synth-step-%:
	@rm -f $(SYN_BUILD)/synth_$*.pass
	@echo "synth: $* started"
	@$(MAKE) --no-print-directory SYN_VARIANT=$(word 1,$(subst ., ,$*)) \
	  $(if $(filter glue,$(word 2,$(subst ., ,$*))),synth-glue,synth-unit-$(word 2,$(subst ., ,$*))) \
	  > $(SYN_BUILD)/synth_$*.log 2>&1 || \
	  { echo "synth: $* failed"; tail -30 $(SYN_BUILD)/synth_$*.log; exit 1; }
	@touch $(SYN_BUILD)/synth_$*.pass
	@echo "synth: $* passed"

# The units, glue and timing of /C alone
synth-c:
	$(MAKE) --no-print-directory -k -j$(SYN_JOBS) $(addprefix synth-step-c.,$(SYN_UNITS_c) glue)
	$(MAKE) --no-print-directory synth-time SYN_VARIANT=c

# Layout
#
# Every block is laid out alone from the one configuration and SDC: each unit
# of the core, the glue modules of the core that have logic of their own and
# the reset synchronizer. A block of up to 40,000 cells at full size is laid
# out at full size, a larger one at a reduced geometry of its variant. The
# map engines are far larger than what a layout run here can hold even at a
# reduced geometry, so each is laid out by its parts, every module that
# aqf_map_dram or aqf_map_nand instantiates. A block is VARIANT.TOP.
PNR_FULL    := aqf_regs aqf_errhdl aqf_rdroute aqf_core_bufcmd aqf_core_erase_hold \
               aqf_core_fatal_drop aqf_rst_sync aqf_core_map_share
PNR_MAP_d   := aqf_map_arb aqf_map_pipe aqf_map_miss aqf_map_fill aqf_map_wb aqf_map_results
PNR_MAP_c   := aqf_mapc_front aqf_mapc_cache aqf_mapc_exec aqf_mapc_data aqf_mapc_dir \
               aqf_mapc_fetch aqf_mapc_copy aqf_mapc_wb aqf_mapc_issue
PNR_BLOCKS  ?= $(addprefix d.,aqf_regs aqf_errhdl aqf_rdroute aqf_core_bufcmd \
                 aqf_core_erase_hold aqf_core_fatal_drop aqf_rst_sync aqf_blkmgr aqf_diesched \
                 aqf_gc aqf_alloc aqf_intake $(PNR_MAP_d)) \
               $(addprefix c.,aqf_regs aqf_core_map_share aqf_blkmgr aqf_diesched aqf_gc \
                 $(PNR_MAP_c))

# Reduced geometries. The map cache of /D keeps 64 sets, so that its data
# banks stay in macros rather than in 16,000 flops.
PNR_GEOMETRY_d := AQF_CHANNELS=1 AQF_DIES_PER_CHANNEL=2 AQF_PLANES=2 AQF_PAGES_PER_BLOCK=16 \
                  AQF_SUPERBLOCKS=16 AQF_MAP_SETS=64 AQF_DESCRIPTORS=16 AQF_MISS_SLOTS=8 \
                  AQF_WRITEBACK_LINES=8 AQF_MAP_WAITERS=32
# The /C map engine needs segments at least as wide as its sets, which the
# /D geometry above does not give
PNR_GEOMETRY_c := AQF_CHANNELS=2 AQF_DIES_PER_CHANNEL=2 AQF_PLANES=2 AQF_PAGES_PER_BLOCK=16 \
                  AQF_SUPERBLOCKS=32 AQF_MAP_SETS=16 AQF_DESCRIPTORS=64 AQF_SEGMENT_SETS=2 \
                  AQF_SEGMENT_WAYS=2

pnr_variant  = $(word 1,$(subst ., ,$(1)))
pnr_top      = $(word 2,$(subst ., ,$(1)))
pnr_geometry = $(if $(filter $(PNR_FULL),$(call pnr_top,$(1))),,$(PNR_GEOMETRY_$(call pnr_variant,$(1))))

# Layout of one top (SYN_TOP) at the geometry of SYN_DEFINES, through the
# stock flow to the routed and filled design
SYN_TOP    ?= $(SYN_DESIGN)
PNR_CORES  ?= 2
PNR_JOBS   ?= 3
PNR_NAME   := pnr_$(SYN_PREFIX)$(SYN_TOP)
PNR_FLOW   := $(MAKE) --no-print-directory -C $(SYN_BUILD) -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(SYN_CONFIG) SYN_VARIANT=$(SYN_VARIANT) SYN_TOP=$(SYN_TOP) \
              FLOW_VARIANT=$(PNR_NAME) NUM_CORES=$(PNR_CORES)

PNR_RESULTS := $(SYN_RESULTS)/$(PNR_NAME)
PNR_REPORTS := $(SYN_REPORTS)/$(PNR_NAME)
PNR_LOG     := $(SYN_BUILD)/logs/asap7/$(SYN_DESIGN)/$(PNR_NAME)
PNR_CORNERS := WC BC
IVERILOG_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                 $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: pnr pnr-top pnr-flow pnr-report pnr-timing pnr-gl

# Each block runs as one step of its own, PNR_JOBS at a time, with its log in
# $(SYN_BUILD). A failed block does not stop the others, and the run fails
# at its end.
pnr:
	mkdir -p $(SYN_BUILD)
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-block-,$(PNR_BLOCKS)) || status=1; \
	for block in $(PNR_BLOCKS); do \
	  if [ -e $(SYN_BUILD)/pnr_$$block.pass ]; then echo "pnr: $$block pass"; \
	  else echo "pnr: $$block FAILED (see $(SYN_BUILD)/pnr_$$block.log)"; fi; \
	done; \
	exit $$status

pnr-block-%:
	@rm -f $(SYN_BUILD)/pnr_$*.pass
	@echo "pnr: $* started"
	@$(MAKE) --no-print-directory pnr-top SYN_VARIANT=$(call pnr_variant,$*) \
	  SYN_TOP=$(call pnr_top,$*) SYN_DEFINES="$(call pnr_geometry,$*)" \
	  > $(SYN_BUILD)/pnr_$*.log 2>&1 || \
	  { echo "pnr: $* failed"; tail -30 $(SYN_BUILD)/pnr_$*.log; exit 1; }
	@touch $(SYN_BUILD)/pnr_$*.pass
	@echo "pnr: $* passed"

# The report steps run on whatever the flow left, and each fails on its own
pnr-top: pnr-flow
	$(MAKE) --no-print-directory -k pnr-report

# The flow's rules fail under -j and -k from an outer make, so it gets a
# make of its own
pnr-flow:
	mkdir -p $(SYN_BUILD)
	TMPDIR=/tmp MAKEFLAGS= $(PNR_FLOW) finish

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
	  SYN_LIBS="$$(MAKEFLAGS= $(PNR_FLOW) -s print-$${corner}_LIB_FILES | sed "s/^$${corner}_LIB_FILES: //")" \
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
	  $(IVERILOG_CELLS) $(abspath $(MACRO_SIM))
