# GC, pacing, wear-leveling and suspend tests, NAME:SEED:PLUSARGS

GC_TESTS_SMALL := \
  gc_overwrite_relocating:1:+max_cycles=3000000,+quiet,+tr=2000,+tprog=600,+tbers=2000 \
  gc_episodes:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000 \
  gc_reserve_floor:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000 \
  gc_slow_reads:1:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000 \
  wear_level:1:+max_cycles=5000000,+quiet,+tprog=600,+tbers=2000 \
  read_meets_fourth_suspend:1:+max_cycles=2000000,+quiet,+tprog=600 \
  read_wait:1:+max_cycles=4000000,+quiet

GC_TESTS_PERF := \
  latency_gc:1:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000

# Long runs, outside make test
GC_TESTS_READ_WAIT := read_wait:2:+max_cycles=40000000,+quiet,+read_wait_commands=200000
GC_TESTS_WA := wa_steady:1:+max_cycles=200000000,+quiet,+handles=16384,+tr=50,+tprog=100,+tbers=300,+txfer=1

WA_GEOMETRY := +define+AQF_CHANNELS=2 +define+AQF_DIES_PER_CHANNEL=2 +define+AQF_PLANES=2 \
               +define+AQF_PAGES_PER_BLOCK=64 +define+AQF_SUPERBLOCKS=256 \
               +define+AQF_DESCRIPTORS=64

# The GC tests are compiled through run_gc_test from dispatch.svh. Until
# dispatch.svh and tests.svh call and include them, the builds below use
# copies with the hook added.
GC_HOOK_DIR := $(TB_BUILD)/gc_hook
GC_BUILDS   := $(TB_BUILD)/gc_small $(TB_BUILD)/gc_perf $(TB_BUILD)/gc_wa

$(GC_HOOK_DIR)/dispatch.svh: dv/tests/dispatch.svh dv/tests/tests.svh
	mkdir -p $(GC_HOOK_DIR)
	cp dv/tests/tests.svh $(GC_HOOK_DIR)/tests.svh
	cp dv/tests/dispatch.svh $(GC_HOOK_DIR)/dispatch.svh
	grep -q aqf_tests_gc.svh dv/tests/tests.svh || \
	  printf '`include "aqf_tests_gc.svh"\n`include "dispatch_gc.svh"\n' >> $(GC_HOOK_DIR)/tests.svh
	grep -q run_gc_test dv/tests/dispatch.svh || \
	  sed -i 's/^\( *\)default: error(\(.*\));$$/\1default: begin\n\1  bit gc_found;\n\1  run_gc_test(name, gc_found);\n\1  if (!gc_found) error(\2);\n\1end/' \
	  $(GC_HOOK_DIR)/dispatch.svh
	grep -q run_gc_test $(GC_HOOK_DIR)/dispatch.svh

GC_FLAGS := -I$(GC_HOOK_DIR) $(TB_FLAGS)

$(TB_BUILD)/gc_small/Vtb_top: $(TB_DEPS) $(GC_HOOK_DIR)/dispatch.svh
	$(VSIM) $(SMALL_GEOMETRY) $(GC_FLAGS) -Mdir $(TB_BUILD)/gc_small -f $(RTL_D_F) $(MACRO_SIM) \
	  $(TB_SOURCES)

$(TB_BUILD)/gc_perf/Vtb_top: $(TB_DEPS) $(GC_HOOK_DIR)/dispatch.svh
	$(VSIM) $(PERF_GEOMETRY) $(GC_FLAGS) -Mdir $(TB_BUILD)/gc_perf -f $(RTL_D_F) $(MACRO_SIM) \
	  $(TB_SOURCES)

$(TB_BUILD)/gc_wa/Vtb_top: $(TB_DEPS) $(GC_HOOK_DIR)/dispatch.svh
	$(VSIM) $(WA_GEOMETRY) $(GC_FLAGS) -Mdir $(TB_BUILD)/gc_wa -f $(RTL_D_F) $(MACRO_SIM) \
	  $(TB_SOURCES)

.PHONY: test-top-gc test-top-gc-small test-top-gc-perf read-wait wa

test-top-gc: test-top-gc-small test-top-gc-perf

test-top-gc-small: $(TB_BUILD)/gc_small/Vtb_top
	$(foreach t,$(GC_TESTS_SMALL),$(call tb_run,$(t),small,$(TB_BUILD)/gc_small/Vtb_top)) true

test-top-gc-perf: $(TB_BUILD)/gc_perf/Vtb_top
	$(foreach t,$(GC_TESTS_PERF),$(call tb_run,$(t),perf,$(TB_BUILD)/gc_perf/Vtb_top)) true

read-wait: $(TB_BUILD)/gc_small/Vtb_top
	$(foreach t,$(GC_TESTS_READ_WAIT),$(call tb_run,$(t),small,$(TB_BUILD)/gc_small/Vtb_top)) true

wa: $(TB_BUILD)/gc_wa/Vtb_top
	$(foreach t,$(GC_TESTS_WA),$(call tb_run,$(t),wa,$(TB_BUILD)/gc_wa/Vtb_top)) true

TOP_TARGETS += test-top-gc
ALL_TESTS += $(foreach t,$(GC_TESTS_SMALL),small.$(call tb_name,$(t)).$(call tb_seed,$(t))) \
             $(foreach t,$(GC_TESTS_PERF),perf.$(call tb_name,$(t)).$(call tb_seed,$(t)))
