# AXI error tests at the retry limit and the fatal error, NAME:SEED:PLUSARGS

AXI_TESTS_SMALL := \
  edge_axi_transient:1:+max_cycles=3000000,+quiet \
  edge_axi_error_rewrite:1:+max_cycles=1500000,+quiet,+axi_stall=10 \
  edge_axi_fatal:1:+max_cycles=2500000,+quiet

.PHONY: test-top-axi

test-top-axi: $(TB_SMALL_BUILD)/Vtb_top
	$(foreach t,$(AXI_TESTS_SMALL),$(call tb_run,$(t),small,$(TB_SMALL_BUILD)/Vtb_top)) true

TOP_TARGETS += test-top-axi
ALL_TESTS += $(foreach t,$(AXI_TESTS_SMALL),small.$(call tb_name,$(t)).$(call tb_seed,$(t)))
