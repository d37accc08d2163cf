# Scrub map range, kind 5 record fields, /C format, logical space, pacing
# floor and GC_CREDIT read tests, NAME:SEED:PLUSARGS

RULES_TESTS_SMALL := \
  scrub_map_range:2:+max_cycles=3000000,+quiet,+owned_stale,+tprog=600,+tbers=2000 \
  errlog_read_location:1:+max_cycles=1000000,+quiet \
  fill_logical_space:1:+max_cycles=10000000,+quiet,+tr=20,+tprog=600,+tbers=2000 \
  pacing_floor:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000 \
  credit_whole_read:1:+max_cycles=4000000,+quiet,+tprog=600,+tbers=2000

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
