# GC, pacing, wear-leveling and suspend tests, NAME:SEED:PLUSARGS
# gc_slow_reads is bound by die read time, as every host and GC read takes
# 3,000 cycles; seed 1 ends after about 5.8M cycles.

GC_TESTS_SMALL := \
  gc_overwrite_relocating:1:+max_cycles=3000000,+quiet,+tr=2000,+tprog=600,+tbers=2000 \
  gc_episodes:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000 \
  gc_reserve_floor:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000 \
  gc_slow_reads:1:+max_cycles=8000000,+quiet,+tprog=600,+tbers=2000 \
  wear_level:1:+max_cycles=5000000,+quiet,+tprog=600,+tbers=600 \
  wear_unbroken:1:+max_cycles=2500000,+quiet \
  gc_erase_after_program:1:+max_cycles=1500000,+quiet,+tprog=600,+tbers=2000 \
  seq_next_rebuild:1:+max_cycles=1500000,+quiet,+tprog=600,+tbers=2000 \
  read_meets_fourth_suspend:1:+max_cycles=2000000,+quiet,+tprog=600 \
  read_wait:1:+max_cycles=4000000,+quiet \
  read_enqueue_gc:1:+max_cycles=1500000,+quiet,+run_cycles=655000 \
  pace_write_rate:1:+max_cycles=6000000,+quiet,+tprog=600,+tbers=2000 \
  wa_small:1:+max_cycles=4000000,+quiet,+tr=20,+tprog=60,+tbers=100 \
  wa_small:2:+max_cycles=5000000,+quiet,+tr=200,+tprog=3000,+tbers=10000

GC_TESTS_PERF := \
  latency_gc:1:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000

# Long runs, outside make test. The write-amplification run uses short NAND
# times because GC reads bound its speed, and the greedy figure does not
# depend on them.
GC_TESTS_READ_WAIT := read_wait:2:+max_cycles=40000000,+quiet,+progress=1000000,+read_wait_commands=200000,+suspend_hold=2000,+suspend_hold_last=8000
GC_TESTS_WA := wa_steady:1:+max_cycles=200000000,+quiet,+progress=1000000,+handles=16384,+tr=10,+tprog=50,+tbers=100,+txfer=1

WA_GEOMETRY := +define+AQF_CHANNELS=2 +define+AQF_DIES_PER_CHANNEL=2 +define+AQF_PLANES=2 \
               +define+AQF_PAGES_PER_BLOCK=64 +define+AQF_SUPERBLOCKS=256 \
               +define+AQF_DESCRIPTORS=64

$(TB_BUILD)/gc_wa/Vtb_top: $(TB_DEPS)
	$(VSIM) $(WA_GEOMETRY) $(TB_FLAGS) -Mdir $(TB_BUILD)/gc_wa -f $(RTL_D_F) $(MACRO_SIM) \
	  $(TB_SOURCES)

.PHONY: test-top-gc test-top-gc-small test-top-gc-perf read-wait wa

test-top-gc: test-top-gc-small test-top-gc-perf

test-top-gc-small: $(TB_SMALL_BUILD)/Vtb_top
	$(foreach t,$(GC_TESTS_SMALL),$(call tb_run,$(t),small,$(TB_SMALL_BUILD)/Vtb_top)) true

test-top-gc-perf: $(TB_PERF_BUILD)/Vtb_top
	$(foreach t,$(GC_TESTS_PERF),$(call tb_run,$(t),perf,$(TB_PERF_BUILD)/Vtb_top)) true

read-wait: $(TB_SMALL_BUILD)/Vtb_top
	$(foreach t,$(GC_TESTS_READ_WAIT),$(call tb_run,$(t),small,$(TB_SMALL_BUILD)/Vtb_top)) true

wa: $(TB_BUILD)/gc_wa/Vtb_top
	$(foreach t,$(GC_TESTS_WA),$(call tb_run,$(t),wa,$(TB_BUILD)/gc_wa/Vtb_top)) true

TOP_TARGETS += test-top-gc
ALL_TESTS += $(foreach t,$(GC_TESTS_SMALL),small.$(call tb_name,$(t)).$(call tb_seed,$(t))) \
             $(foreach t,$(GC_TESTS_PERF),perf.$(call tb_name,$(t)).$(call tb_seed,$(t)))
