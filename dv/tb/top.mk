# Top-level testbench: simulator builds and test runs

TB_BUILD       := $(BUILD)/tb
TB_SMALL_BUILD := $(TB_BUILD)/top_small
TB_PERF_BUILD  := $(TB_BUILD)/top_perf

PERF_GEOMETRY := +define+AQF_CHANNELS=16 +define+AQF_DIES_PER_CHANNEL=4 +define+AQF_PLANES=4 \
                 +define+AQF_PAGES_PER_BLOCK=16 +define+AQF_SUPERBLOCKS=64

TB_MODELS  := dv/tb/aqf_tb_pkg.sv dv/tb/aqf_nand_channel.sv dv/tb/aqf_buffer_model.sv \
              dv/tb/aqf_host_driver.sv dv/tb/aqf_axi_dram.sv dv/tb/aqf_apb_driver.sv
TB_SOURCES := $(wildcard dv/ref/aqf_ref_pkg.sv) $(TB_MODELS) dv/tb/aqf_port_checks.sv \
              dv/tb/aqf_probes.sv dv/tb/tb_top.sv
TB_DEPS    := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/macros/*.sv dv/tb/*.sv dv/tb/*.vlt \
                         dv/ref/*.sv dv/tests/*.svh)

# The tasks of tb_top are compiled as functions of their own (tb_top.vlt),
# so the model comes out as many C++ files of moderate size, compiled by
# TB_JOBS compilers at once. The later options override the ones in VSIM.
#
# Verilator 5.052 joins the C++ files into as many compile units as the
# first -j in VSIM asks for, two, whatever --build-jobs says later. The perf
# build then compiled its per-cycle code as two files of 13 MB, each about
# half of the build's 1,173 s of CPU time in one compiler, which set its
# build time. We ask for one compile unit a compiler job instead.
#
# Verilator's per-cycle functions are split at 3,000 statements. At 20,000
# they were single functions of up to 1.6 MB, which gcc at -O2 compiles far
# more slowly per megabyte than small ones. On the small build the model's
# compile CPU time fell from 719 s to 440 s (with one compile unit a file at
# 20,000 and eight units at 3,000), and small.rw_random.1 ran the same
# 342,538 cycles in 20.0 s of CPU time against 21.2 s.
#
# The model's per-cycle code is compiled at -O2 rather than Verilator's -Os.
# On the small build this took 36% more compile CPU time and ran
# small.rw_random.1 in 27% less, and the top-level tests run for far longer
# than their builds take.
TB_JOBS    ?= $(SIM_JOBS)
TB_FLAGS   := --timescale 1ns/1ps -Irtl -Idv/tb -Idv/ref -Idv/tests --top-module tb_top -o Vtb_top \
              dv/tb/tb_top.vlt --output-split 20000 --output-split-cfuncs 3000 \
              -j $(TB_JOBS) --build-jobs $(TB_JOBS) --output-groups $(TB_JOBS) -MAKEFLAGS OPT_FAST=-O2

# Test lists TOP_TESTS_SMALL and TOP_TESTS_PERF, entries NAME:SEED:PLUSARGS
-include dv/tests/tests.mk
-include dv/tests/tests_regs.mk

tb_comma := ,
tb_name   = $(word 1,$(subst :, ,$(1)))
tb_seed   = $(word 2,$(subst :, ,$(1)))
tb_args   = $(subst $(tb_comma), ,$(word 3,$(subst :, ,$(1))))

# A list of tests runs up to TEST_JOBS at a time in the background. The
# recipe's shell waits for the last ones when it exits.
TEST_JOBS ?= 1
tb_run    = trap wait EXIT; \
            [ $${tb_running:-0} -lt $(TEST_JOBS) ] || { wait -n; tb_running=$$((tb_running - 1)); }; \
            dv/bin/run_test $(2).$(call tb_name,$(1)).$(call tb_seed,$(1)) $(RESULTS) \
            $(3) +test=$(call tb_name,$(1)) +seed=$(call tb_seed,$(1)) $(call tb_args,$(1)) \
            +verilator+quiet & tb_running=$$(($${tb_running:-0} + 1));

# GC, pacing and suspend tests with their own builds
-include dv/tests/tests_gc.mk

# NAND error handling tests with their own build
-include dv/tests/tests_err.mk

# AXI error, APB reset, flash transfer and pre-format tests
-include dv/tests/tests_edge.mk
# Recovery, durability and owned-handle tests
-include dv/tests/tests_recovery.mk
# AXI error limit and fatal error tests
-include dv/tests/tests_axi.mk
# Program fails against power loss, busy slots and the map sweep
-include dv/tests/tests_fail.mk
-include dv/tests/tests_c.mk
# Failed-block retirement, fatal-error completion and quiesced-state tests
-include dv/tests/tests_settle.mk
# Scrub range, error records, format, logical space and pacing
-include dv/tests/tests_rules.mk
# GC pacing against a quiesce, the reserve and the balance bounds
-include dv/tests/tests_pace.mk

$(TB_SMALL_BUILD)/Vtb_top: $(TB_DEPS)
	$(VSIM) $(SMALL_GEOMETRY) $(TB_FLAGS) -Mdir $(TB_SMALL_BUILD) -f $(RTL_D_F) $(MACRO_SIM) \
	  $(TB_SOURCES) \
	  $(REGS_DPI_FLAGS)

$(TB_PERF_BUILD)/Vtb_top: $(TB_DEPS)
	$(VSIM) $(PERF_GEOMETRY) $(TB_FLAGS) -Mdir $(TB_PERF_BUILD) -f $(RTL_D_F) $(MACRO_SIM) \
	  $(TB_SOURCES)

.PHONY: test-top test-top-small test-top-perf tb-selftest

test-top: test-top-small test-top-perf

test-top-small: $(TB_SMALL_BUILD)/Vtb_top
	$(foreach t,$(TOP_TESTS_SMALL),$(call tb_run,$(t),small,$(TB_SMALL_BUILD)/Vtb_top)) true

test-top-perf: $(TB_PERF_BUILD)/Vtb_top
	$(foreach t,$(TOP_TESTS_PERF),$(call tb_run,$(t),perf,$(TB_PERF_BUILD)/Vtb_top)) true

# Model self-tests, without the block
TB_SELFTESTS := nand axi

$(TB_BUILD)/%_selftest/Vsim: dv/tb/selftest/tb_%_selftest.sv $(TB_MODELS) rtl/aqf_pkg.sv
	$(VSIM) $(SMALL_GEOMETRY) --timescale 1ns/1ps -Irtl -Mdir $(TB_BUILD)/$*_selftest -o Vsim \
	  --top-module tb_$*_selftest rtl/aqf_pkg.sv $(TB_MODELS) dv/tb/selftest/tb_$*_selftest.sv

tb-selftest: $(foreach s,$(TB_SELFTESTS),$(TB_BUILD)/$(s)_selftest/Vsim)
	$(foreach s,$(TB_SELFTESTS),dv/bin/run_test tb.$(s)_selftest $(RESULTS) \
	  $(TB_BUILD)/$(s)_selftest/Vsim;) true

TOP_TARGETS += tb-selftest test-top-small test-top-perf
ALL_TESTS += $(foreach s,$(TB_SELFTESTS),tb.$(s)_selftest) \
             $(foreach t,$(TOP_TESTS_SMALL),small.$(call tb_name,$(t)).$(call tb_seed,$(t))) \
             $(foreach t,$(TOP_TESTS_PERF),perf.$(call tb_name,$(t)).$(call tb_seed,$(t)))

# make test runs each test of these lists as a target of its own, so that
# make -j takes tests and builds from one pool of job slots. The runs named
# in TB_LONG_RUNS start first, longest first, because the test stage cannot
# end before its longest run. The group targets above stay for running one
# list by hand.
TB_FIRST_BUILDS := $(TB_SMALL_BUILD)/Vtb_top $(TB_PERF_BUILD)/Vtb_top
TB_FIRST_BUILDS += $(TB_C_BUILD)/Vtb_top
TB_LIST_TARGETS := test-top-small test-top-perf test-top-edge test-top-err test-top-gc \
                   test-top-recovery test-top-c test-top-axi test-top-fail test-top-settle \
                   test-top-rules test-top-pace
TB_SMALL_RUNS   := $(TOP_TESTS_SMALL) $(EDGE_TESTS_SMALL) $(ERR_TESTS_SMALL) $(GC_TESTS_SMALL) \
                   $(REC_TESTS_SMALL) $(AXI_TESTS_SMALL) $(FAIL_TESTS_SMALL) $(SETTLE_TESTS_SMALL) \
                   $(RULES_TESTS_SMALL) $(PACE_TESTS_SMALL)
TB_PERF_RUNS    := $(TOP_TESTS_PERF) $(GC_TESTS_PERF)

# Longest runs of the last CI test stage, longest first
TB_LONG_RUNS := \
  perf.latency_gc.1 \
  small.gc_slow_reads.1 \
  c.gc_overwrite_relocating.1 \
  perf.read_rate.1 \
  c.reset_mid_traffic.1 \
  c.wear_level.1 \
  small.pace_wear_pair.1 \
  small.pace_wear_pair.2 \
  small.gc_reserve_floor.1 \
  small.gc_episodes.1 \
  small.wear_unbroken.1 \
  small.read_wait.1 \
  small.wear_level.1 \
  small.reset_mid_traffic.1 \
  small.reset_sequencer.1 \
  small.gc_overwrite_relocating.1 \
  small.read_enqueue_gc.1 \
  small.rw_random.1 \
  small.rw_random.3 \
  perf.latency_miss.1 \
  small.regs_counters.1 \
  small.rw_random.2 \
  small.regs_reset.1 \
  perf.latency_hit.1

tb_id = $(2).$(call tb_name,$(1)).$(call tb_seed,$(1))

define tb_run_rule
.PHONY: run-$(call tb_id,$(1),$(2))
run-$(call tb_id,$(1),$(2)): $(3)
	dv/bin/run_test $(call tb_id,$(1),$(2)) $(RESULTS) $(3) +test=$(call tb_name,$(1)) \
	  +seed=$(call tb_seed,$(1)) $(call tb_args,$(1)) +verilator+quiet
TB_RUN_IDS += $(call tb_id,$(1),$(2))
endef

TB_RUN_IDS :=
$(foreach t,$(TB_SMALL_RUNS),$(eval $(call tb_run_rule,$(t),small,$(TB_SMALL_BUILD)/Vtb_top)))
$(foreach t,$(TB_PERF_RUNS),$(eval $(call tb_run_rule,$(t),perf,$(TB_PERF_BUILD)/Vtb_top)))
$(foreach t,$(C_TESTS) $(SETTLE_TESTS_C),$(eval $(call tb_run_rule,$(t),c,$(TB_C_BUILD)/Vtb_top)))

TOP_RUNS := $(addprefix run-,$(filter $(TB_RUN_IDS),$(TB_LONG_RUNS)) \
              $(filter-out $(TB_LONG_RUNS),$(TB_RUN_IDS)))
