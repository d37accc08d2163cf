# Scrub map range, kind 5 record fields, /C format, logical space, pacing
# floor, GC_CREDIT read and pacing hold and catch-up tests, NAME:SEED:PLUSARGS

RULES_TESTS_SMALL := \
  scrub_map_range:2:+max_cycles=3000000,+quiet,+owned_stale,+tprog=600,+tbers=2000 \
  errlog_read_location:1:+max_cycles=1000000,+quiet \
  fill_logical_space:1:+max_cycles=10000000,+quiet,+tr=20,+tprog=600,+tbers=2000 \
  pacing_floor:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000 \
  credit_whole_read:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000 \
  pace_hold_above_start:1:+max_cycles=3000000,+quiet,+tr=200,+tprog=3000,+tbers=10000 \
  pace_idle_catch_up:1:+max_cycles=3000000,+quiet,+tr=200,+tprog=3000,+tbers=10000

RULES_TESTS_C := \
  format_then_serve:1:+max_cycles=2000000,+quiet \
  errlog_read_location:1:+max_cycles=2000000,+quiet

C_TESTS += $(RULES_TESTS_C)

.PHONY: test-top-rules

test-top-rules: $(TB_SMALL_BUILD)/Vtb_top $(TB_C_BUILD)/Vtb_top
	$(foreach t,$(RULES_TESTS_SMALL),$(call tb_run,$(t),small,$(TB_SMALL_BUILD)/Vtb_top)) \
	$(foreach t,$(RULES_TESTS_C),$(call tb_run,$(t),c,$(TB_C_BUILD)/Vtb_top)) true

TOP_TARGETS += test-top-rules
ALL_TESTS += $(foreach t,$(RULES_TESTS_SMALL),small.$(call tb_name,$(t)).$(call tb_seed,$(t))) \
             $(foreach t,$(RULES_TESTS_C),c.$(call tb_name,$(t)).$(call tb_seed,$(t)))

# /C format build. Its directory (7,168 translation pages) is far longer
# than its 256 superblocks, so the directory sweep outlasts the block
# manager's part of the format by several thousand cycles, which the small
# /C build's four pages cannot show. The rest is the /C build's.
TB_C_FORMAT_BUILD := $(TB_BUILD)/top_c_format
C_FORMAT_GEOMETRY := +define+AQF_CHANNELS=2 +define+AQF_DIES_PER_CHANNEL=4 +define+AQF_PLANES=4 \
                     +define+AQF_PAGES_PER_BLOCK=1024 +define+AQF_SUPERBLOCKS=256 \
                     +define+AQF_MAP_SETS=16 +define+AQF_DESCRIPTORS=64 +define+AQF_VARIANT_C \
                     +define+AQF_SEGMENT_SETS=2 +define+AQF_SEGMENT_WAYS=2

RULES_TESTS_C_FORMAT := \
  format_then_serve:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=600

$(TB_C_FORMAT_BUILD)/Vtb_top: $(TB_DEPS)
	$(VSIM) $(C_FORMAT_GEOMETRY) $(TB_FLAGS) -Mdir $(TB_C_FORMAT_BUILD) -f $(RTL_C_F) \
	  $(MACRO_SIM) $(TB_SOURCES)

.PHONY: test-top-c-format

test-top-c-format: $(TB_C_FORMAT_BUILD)/Vtb_top
	$(foreach t,$(RULES_TESTS_C_FORMAT),$(call tb_run,$(t),c_format,$(TB_C_FORMAT_BUILD)/Vtb_top)) true

TOP_TARGETS += test-top-c-format
ALL_TESTS += $(foreach t,$(RULES_TESTS_C_FORMAT),c_format.$(call tb_name,$(t)).$(call tb_seed,$(t)))
