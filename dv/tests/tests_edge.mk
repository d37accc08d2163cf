# AXI error, APB reset, flash transfer and pre-format tests, NAME:SEED:PLUSARGS
# edge_txfer_reads moves 40 cycles a unit over the channel bus, so a
# program's data takes 960 cycles against a tR of 200.

EDGE_TESTS_SMALL := \
  edge_axi_error_single:1:+max_cycles=3000000,+quiet \
  edge_axi_error_repeat:1:+max_cycles=4000000,+quiet,+axi_stall=20 \
  edge_apb_reset:1:+max_cycles=2000000,+quiet \
  edge_txfer_reads:1:+max_cycles=4000000,+quiet,+tr=200,+txfer=40 \
  edge_no_gc_before_format:1:+max_cycles=3000000,+quiet

# Offers on every stream in reset and in the first cycles after
EDGE_TESTS_SMALL += edge_reset_offers:1:+max_cycles=1500000,+quiet

.PHONY: test-top-edge

test-top-edge: $(TB_SMALL_BUILD)/Vtb_top
	$(foreach t,$(EDGE_TESTS_SMALL),$(call tb_run,$(t),small,$(TB_SMALL_BUILD)/Vtb_top)) true

TOP_TARGETS += test-top-edge
ALL_TESTS += $(foreach t,$(EDGE_TESTS_SMALL),small.$(call tb_name,$(t)).$(call tb_seed,$(t)))
