# /C top-level build and tests, NAME:SEED:PLUSARGS
# The /C build is the small geometry with a segment cache of 2 sets of 2
# ways (16 KiB), against 14 segments of map, so that segments miss, are
# evicted and are written back. The watchdogs are twice those of the /D
# lists, because every map miss is a NAND read.

RTL_C_F     ?= rtl/aqf_ftl_c.f
TB_C_BUILD  := $(TB_BUILD)/top_c
C_GEOMETRY  := $(SMALL_GEOMETRY) +define+AQF_VARIANT_C +define+AQF_SEGMENT_SETS=2 \
               +define+AQF_SEGMENT_WAYS=2

C_TESTS_HOST := \
  smoke:1:+max_cycles=600000 \
  rw_random:1:+max_cycles=4000000 \
  rw_random:2:+max_cycles=4000000,+cpl_stall=30,+buf_stall=30,+fcmd_stall=30 \
  rw_random:3:+max_cycles=4000000,+cpl_stall=10,+buf_stall=50,+fcmd_stall=20,+host_idle=20 \
  overlap:1:+max_cycles=1200000 \
  buffer_hit:1:+max_cycles=1200000 \
  pad_timeout:1:+max_cycles=400000 \
  flush:1:+max_cycles=1600000,+cpl_stall=20 \
  trim:1:+max_cycles=1000000 \
  unmapped:1:+max_cycles=400000 \
  aborted:1:+max_cycles=600000 \
  uncorrectable:1:+max_cycles=600000 \
  reset_mid_traffic:1:+max_cycles=4000000 \
  reset_sequencer:1:+max_cycles=4000000,+tsusp=50

C_TESTS_GC := \
  gc_overwrite_relocating:1:+max_cycles=6000000,+quiet,+tr=2000,+tprog=600,+tbers=2000 \
  wear_level:1:+max_cycles=10000000,+quiet,+tprog=600,+tbers=600 \
  gc_erase_after_program:1:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000 \
  seq_next_rebuild:1:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000 \
  read_meets_fourth_suspend:1:+max_cycles=4000000,+quiet,+tprog=600

C_TESTS_ERR := \
  err_program_fail_stripe:1:+max_cycles=8000000,+quiet,+tprog=600,+tbers=2000 \
  err_program_fail_overwrite:1:+max_cycles=6000000,+quiet,+tprog=600,+tbers=2000 \
  err_summary_fail:1:+max_cycles=8000000,+quiet,+tprog=600,+tbers=2000 \
  err_erase_fail:1:+max_cycles=10000000,+quiet,+tprog=600,+tbers=2000 \
  err_host_uncorrectable:1:+max_cycles=2000000,+quiet \
  err_gc_lost:1:+max_cycles=8000000,+quiet,+tprog=600,+tbers=2000 \
  err_summary_unit_lost:1:+max_cycles=8000000,+quiet,+tprog=600,+tbers=2000 \
  err_mixed:1:+max_cycles=16000000,+quiet,+tprog=600,+tbers=2000

C_TESTS_MAP := \
  mapc_writeback_races:1:+max_cycles=4000000,+quiet \
  mapc_latency_hit:1:+max_cycles=1000000,+quiet \
  mapc_dir_window:1:+max_cycles=2000000,+quiet \
  mapc_pace_steady:1:+max_cycles=12000000,+quiet,+tprog=600,+tbers=2000,+progress=500000

# Tests that had not finished when the list was last run (see the known
# issues), outside make test until they have
C_TESTS_LONG := \
  gc_episodes:1:+max_cycles=8000000,+quiet,+tprog=600,+tbers=2000 \
  gc_reserve_floor:1:+max_cycles=8000000,+quiet,+tprog=600,+tbers=2000 \
  gc_slow_reads:1:+max_cycles=16000000,+quiet,+tprog=600,+tbers=2000 \
  read_wait:1:+max_cycles=8000000,+quiet,+suspend_hold=2000,+suspend_hold_last=8000 \
  err_mixed:2:+max_cycles=16000000,+quiet,+tprog=600,+tbers=2000,+cpl_stall=20,+buf_stall=20 \
  mapc_reserve_floor:1:+max_cycles=8000000,+quiet,+tprog=600,+tbers=2000

C_TESTS := $(C_TESTS_HOST) $(C_TESTS_GC) $(C_TESTS_ERR) $(C_TESTS_MAP)

$(TB_C_BUILD)/Vtb_top: $(TB_DEPS)
	$(VSIM) $(C_GEOMETRY) $(TB_FLAGS) -Mdir $(TB_C_BUILD) -f $(RTL_C_F) $(MACRO_SIM) \
	  $(TB_SOURCES)

.PHONY: test-top-c test-top-c-map test-top-c-long

test-top-c: $(TB_C_BUILD)/Vtb_top
	$(foreach t,$(C_TESTS),$(call tb_run,$(t),c,$(TB_C_BUILD)/Vtb_top)) true

test-top-c-map: $(TB_C_BUILD)/Vtb_top
	$(foreach t,$(C_TESTS_MAP),$(call tb_run,$(t),c,$(TB_C_BUILD)/Vtb_top)) true

test-top-c-long: $(TB_C_BUILD)/Vtb_top
	$(foreach t,$(C_TESTS_LONG),$(call tb_run,$(t),c,$(TB_C_BUILD)/Vtb_top)) true

TOP_TARGETS += test-top-c
ALL_TESTS += $(foreach t,$(C_TESTS),c.$(call tb_name,$(t)).$(call tb_seed,$(t)))
