# A failed block scrubbed before retirement, completions and program fails
# after a fatal AXI error, and the quiesced state against MAP_* accesses and
# map-program fails, NAME:SEED:PLUSARGS. The fatal-error tests queue more
# write units than the default buffer pool holds, and two of them set
# their own NAND timing for the fill. The second /C quiesce run fails only
# the map program placed during a quiesce, with no random map-program fails,
# at the default NAND timing. The failed-block quiesce test fails a quiesce
# write-back program at seed 1 and writes the quiesce 20 cycles after an
# evicted write-back's fail at seed 2.

SETTLE_TESTS_SMALL := \
  err_summary_behind_fail:1:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000 \
  err_summary_fails_itself:1:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000 \
  edge_axi_fatal_full:1:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000,+handles=16384 \
  edge_axi_fatal_fail:1:+max_cycles=3000000,+quiet,+handles=16384 \
  edge_axi_fatal_flush_lost:1:+max_cycles=3000000,+quiet,+handles=16384 \
  edge_axi_fatal_many_fails:1:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000,+handles=16384 \
  quiesce_map_window:1:+max_cycles=3000000,+quiet,+tprog=600,+tbers=2000

SETTLE_TESTS_C := \
  err_summary_behind_fail:1:+max_cycles=6000000,+quiet,+tprog=600,+tbers=2000 \
  err_summary_fails_itself:1:+max_cycles=6000000,+quiet,+tprog=600,+tbers=2000 \
  mapc_quiesce_fail:1:+max_cycles=8000000,+quiet,+tprog=600,+tbers=2000 \
  mapc_quiesce_fail:2:+max_cycles=8000000,+quiet,+map_fail_max=0 \
  mapc_quiesce_failed_block:1:+max_cycles=8000000,+quiet,+tprog=600,+tbers=2000 \
  mapc_quiesce_failed_block:2:+max_cycles=8000000,+quiet,+tprog=600,+tbers=2000,+quiesce_after=20

.PHONY: test-top-settle

test-top-settle: $(TB_SMALL_BUILD)/Vtb_top $(TB_C_BUILD)/Vtb_top
	$(foreach t,$(SETTLE_TESTS_SMALL),$(call tb_run,$(t),small,$(TB_SMALL_BUILD)/Vtb_top)) \
	$(foreach t,$(SETTLE_TESTS_C),$(call tb_run,$(t),c,$(TB_C_BUILD)/Vtb_top)) true

TOP_TARGETS += test-top-settle
ALL_TESTS += $(foreach t,$(SETTLE_TESTS_SMALL),small.$(call tb_name,$(t)).$(call tb_seed,$(t))) \
             $(foreach t,$(SETTLE_TESTS_C),c.$(call tb_name,$(t)).$(call tb_seed,$(t)))
