# Synthesis and pre-placement timing of aqf_ftl_d at the slow corner

FLOW_HOME   ?= /opt/orfs/flow
STA         ?= sta
PYTHON      ?= python3
SYN_BUILD   := $(abspath $(or $(BUILD),build))/syn
SYN_CONFIG  := $(abspath syn/config.mk)
SYN_CORES   ?= 4
SYN_PATHS   ?= 20

# A reduced build (SYN_DEFINES set) keeps its own results
SYN_VARIANT := $(if $(SYN_DEFINES),reduced,base)
SYN_RESULTS := $(SYN_BUILD)/results/asap7/aqf_ftl_d/$(SYN_VARIANT)
SYN_REPORTS := $(SYN_BUILD)/reports/asap7/aqf_ftl_d/$(SYN_VARIANT)

SYN_FLOW := $(MAKE) --no-print-directory -C $(SYN_BUILD) -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(SYN_CONFIG) FLOW_VARIANT=$(SYN_VARIANT) NUM_CORES=$(SYN_CORES)

.PHONY: synth

# ABC writes its temporary files under TMPDIR
synth:
	mkdir -p $(SYN_BUILD)
	TMPDIR=/tmp $(SYN_FLOW) synth
	SYN_LIBS="$$($(SYN_FLOW) -s print-LIB_FILES | sed 's/^LIB_FILES: //')" \
	  SYN_NETLIST=$(SYN_RESULTS)/1_2_yosys.v SYN_SDC=$(SYN_RESULTS)/1_synth.sdc \
	  SYN_TOP=aqf_ftl_d SYN_PATHS=$(SYN_PATHS) SYN_OUT=$(SYN_REPORTS)/timing.rpt \
	  $(STA) -no_init -no_splash -exit syn/sta.tcl > $(SYN_BUILD)/sta_$(SYN_VARIANT).log 2>&1 || \
	  { tail -20 $(SYN_BUILD)/sta_$(SYN_VARIANT).log; exit 1; }
	$(PYTHON) syn/read_reports.py aqf_ftl_d $(SYN_REPORTS)/synth_stat.txt \
	  $(SYN_REPORTS)/timing.rpt > $(SYN_BUILD)/summary_$(SYN_VARIANT).txt
	cat $(SYN_BUILD)/summary_$(SYN_VARIANT).txt
