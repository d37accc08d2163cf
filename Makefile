# Aqueduct-FTL build, lint and test

SHELL      := /bin/bash
BUILD      ?= build
RESULTS    := $(BUILD)/results
JOBS       ?= $(shell nproc)
SIM_JOBS   ?= 2
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys

RTL_D_F    := rtl/aqf_ftl_d.f
RTL_C_F    := rtl/aqf_ftl_c.f
MACRO_SIM  := dv/macros/aqf_macro_models.sv

# Test geometries
SMALL_GEOMETRY := +define+AQF_CHANNELS=2 +define+AQF_DIES_PER_CHANNEL=2 +define+AQF_PLANES=2 \
                  +define+AQF_PAGES_PER_BLOCK=16 +define+AQF_SUPERBLOCKS=32 \
                  +define+AQF_MAP_SETS=16 +define+AQF_DESCRIPTORS=64
COMMON_RTL := rtl/aqf_pkg.sv rtl/aqf_ram_macro_pkg.sv rtl/aqf_rst_sync.sv rtl/aqf_fifo.sv \
              rtl/aqf_rr_arb.sv rtl/aqf_ram_1p.sv rtl/aqf_ram_2p_tiles.sv rtl/aqf_ram_2p.sv \
              rtl/aqf_ram_2p_reg.sv rtl/aqf_ram_macro.sv rtl/aqf_regfile_macro.sv $(MACRO_SIM)

# Simulation builds: assertions on, warnings left to `make lint`. Each build
# adds its wall time to $(RESULTS)/builds.txt.
#
# Loops of more than four passes are kept as loops in the C++ model. Fully
# unrolled, the loops of the unit benches over blocks and entries gave C++
# files of several megabytes (15 MB and a 14-minute build for the GC bench).
#
# Verilator's run-time library is compiled once for all builds of the tree,
# through the object cache of dv/bin/objcache. The planted-fault copies use
# the cache of the tree they were copied from.
OBJ_CACHE_DIR ?= $(abspath $(BUILD))/objcache
export OBJ_CACHE_DIR
VSIM = mkdir -p $(BUILD)/tb && dv/bin/timed $(RESULTS)/builds.txt $@ \
       $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
       --x-assign unique --x-initial unique --unroll-count 4 \
       -j $(SIM_JOBS) --build-jobs $(SIM_JOBS) -MAKEFLAGS OBJCACHE=$(abspath dv/bin/objcache)

# Each dv/unit/*/unit.mk and dv/tb/top.mk adds its make targets to
# UNIT_TARGETS or TOP_TARGETS and its test names to ALL_TESTS. A target runs
# its tests with dv/bin/run_test, which leaves one verdict per test in
# $(RESULTS).
UNIT_TARGETS :=
TOP_TARGETS  :=
ALL_TESTS    :=

.PHONY: all lint elab test test-run model mutants clean

all: lint test elab

include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tb/top.mk
-include formal/formal.mk
include syn/syn.mk

test:
	rm -rf $(RESULTS)
	$(MAKE) -k test-run; true
	dv/bin/summarize $(RESULTS) dv/known_failures.txt $(ALL_TESTS)

# The top-level builds and runs take the job slots of make -j, the longest
# runs first. The unit builds and tests and the model self-tests run beside
# them in a make of their own, with UNIT_JOBS slots at a lower CPU priority,
# so they use the cores that the top-level work leaves idle and never hold a
# slot that a long run waits for. $(RESULTS)/units.done marks their end.
UNIT_JOBS ?= 3
UNIT_NICE ?= 10
TEST_UNIT_TARGETS := $(UNIT_TARGETS) $(filter tb-selftest,$(TOP_TARGETS))
TEST_TOP_TARGETS  := $(TOP_RUNS) $(filter-out $(TB_LIST_TARGETS) $(TEST_UNIT_TARGETS),$(TOP_TARGETS))

.PHONY: test-run-units test-run-top

test-run:
	{ nice -n $(UNIT_NICE) $(MAKE) -k -j$(UNIT_JOBS) test-run-units; \
	  mkdir -p $(RESULTS); touch $(RESULTS)/units.done; } & \
	$(MAKE) -k test-run-top; wait

test-run-units: $(TEST_UNIT_TARGETS)

test-run-top: $(TEST_TOP_TARGETS)

# Every top-level run waits for both top-level builds. Make resumes its scan
# of the run list where it last stopped rather than at the top, so a run
# whose build finished first would otherwise hold the slots that the
# longest runs of the other build need when it is done (perf.latency_gc.1
# and perf.read_rate.1 were left until last that way).
ifeq ($(MAKECMDGOALS),test-run-top)
$(TEST_TOP_TARGETS): | $(TB_FIRST_BUILDS)
endif

# Verilator -Wall and slang on each shipped build
lint:
	$(VERILATOR) --lint-only -Wall lint/verilator.vlt -f $(RTL_D_F) $(MACRO_SIM) \
	  --top-module aqf_ftl_d
	$(SLANG) -q -f $(RTL_D_F) $(MACRO_SIM) --top aqf_ftl_d
	$(VERILATOR) --lint-only -Wall lint/verilator.vlt -f $(RTL_C_F) $(MACRO_SIM) \
	  --top-module aqf_ftl_c
	$(SLANG) -q -f $(RTL_C_F) $(MACRO_SIM) --top aqf_ftl_c

# Yosys elaboration of each shipped build at full size
ELAB_BUILDS := aqf_ftl_d:$(RTL_D_F) aqf_ftl_c:$(RTL_C_F)

elab:
	mkdir -p $(BUILD)/elab
	@set -e; for build in $(ELAB_BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; log=$(BUILD)/elab/$$top.log; \
	  echo "elab: $$top"; \
	  ELAB_TOP=$$top ELAB_FILELIST=$$list $(YOSYS) -q -l $$log -c syn/elab.tcl; \
	  grep -q "Found and reported 0 problems" $$log || \
	    { echo "elab: the check report is missing from $$log"; exit 1; }; \
	  grep -qE "^ +[0-9]+ cells$$" $$log || \
	    { echo "elab: the cell statistics are missing from $$log"; exit 1; }; \
	  echo "elab: $$top clean"; \
	done

# Planted one-line faults, each run against its catching test
mutants:
	dv/mutants/run_mutants

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
