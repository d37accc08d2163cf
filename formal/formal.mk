# SymbiYosys proofs and their Verilator SVA runs

FORMAL_BUILD    := $(BUILD)/formal
FORMAL_PROOFS   := map_cas diesched_suspend
FORMAL_GEOMETRY := +define+AQF_CHANNELS=2 +define+AQF_DIES_PER_CHANNEL=2 +define+AQF_PLANES=2 \
                   +define+AQF_PAGES_PER_BLOCK=16 +define+AQF_SUPERBLOCKS=32 \
                   +define+AQF_MAP_SETS=2 +define+AQF_DESCRIPTORS=8 +define+AQF_MISS_SLOTS=4 \
                   +define+AQF_WRITEBACK_LINES=2 +define+AQF_MAP_WAITERS=16
FORMAL_MAP_RTL  := rtl/aqf_map_pkg.sv rtl/aqf_map_state.sv rtl/aqf_map_tags.sv rtl/aqf_map_bank.sv rtl/aqf_map_wb.sv rtl/aqf_map_miss.sv rtl/aqf_map_fill.sv \
                   rtl/aqf_map_pipe.sv rtl/aqf_map_results.sv rtl/aqf_map_arb.sv rtl/aqf_map_dram.sv
FORMAL_DIE_RTL  := rtl/aqf_diesched_pkg.sv rtl/aqf_diesched_pool.sv rtl/aqf_diesched_lists.sv \
                   rtl/aqf_diesched_die.sv rtl/aqf_diesched_chan.sv rtl/aqf_diesched.sv
SBY             ?= sby
# Tasks run one at a time, so a proof uses one core.
FORMAL_JOBS     ?= 1

UNIT_TARGETS += test-formal-sva
ALL_TESTS    += sva_map_cas sva_diesched_suspend

.PHONY: formal test-formal-sva

# Every task of every proof runs in an sby call of its own, and the target
# fails if any of them does not pass. Each .sby has its own time limit, and
# a task that reaches it ends with TIMEOUT, which counts as a failure. We
# start one call per task because sby running all tasks of a file with
# --sequential did not start the next task after a TIMEOUT.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@failed=""; \
	for proof in $(FORMAL_PROOFS); do \
	  tasks=$$(cd formal && $(SBY) --dumptasks $$proof.sby); \
	  if [ -z "$$tasks" ]; then echo "$$proof: no tasks"; failed="$$failed $$proof"; fi; \
	  for task in $$tasks; do \
	    (cd formal && $(SBY) -f -j $(FORMAL_JOBS) --prefix $(abspath $(FORMAL_BUILD))/$$proof \
	      $$proof.sby $$task) >$(FORMAL_BUILD)/$${proof}_$$task.log 2>&1 || \
	      failed="$$failed $${proof}_$$task"; \
	    grep -E "DONE|summary: (engine|Elapsed clock|  reached|  unreached|  step)" \
	      $(FORMAL_BUILD)/$${proof}_$$task.log | sed "s/^/$${proof}_$$task: /"; \
	  done; \
	done; \
	if [ -n "$$failed" ]; then echo "formal: failed:$$failed"; exit 1; fi; \
	echo "formal: every proof passed"

$(FORMAL_BUILD)/sva_map/Vtb_sva_map: $(COMMON_RTL) $(FORMAL_MAP_RTL) formal/aqf_formal_map.sv \
                                     formal/tb_sva_map.sv
	@mkdir -p $(FORMAL_BUILD)
	$(VSIM) $(FORMAL_GEOMETRY) -Irtl -Mdir $(FORMAL_BUILD)/sva_map -o Vtb_sva_map \
	  --top-module tb_sva_map $(COMMON_RTL) $(FORMAL_MAP_RTL) formal/aqf_formal_map.sv \
	  formal/tb_sva_map.sv

$(FORMAL_BUILD)/sva_diesched/Vtb_sva_diesched: $(COMMON_RTL) $(FORMAL_DIE_RTL) \
                                               formal/aqf_formal_diesched.sv \
                                               formal/tb_sva_diesched.sv
	@mkdir -p $(FORMAL_BUILD)
	$(VSIM) $(FORMAL_GEOMETRY) -Irtl -Mdir $(FORMAL_BUILD)/sva_diesched -o Vtb_sva_diesched \
	  --top-module tb_sva_diesched $(COMMON_RTL) $(FORMAL_DIE_RTL) \
	  formal/aqf_formal_diesched.sv formal/tb_sva_diesched.sv

test-formal-sva: $(FORMAL_BUILD)/sva_map/Vtb_sva_map $(FORMAL_BUILD)/sva_diesched/Vtb_sva_diesched
	dv/bin/run_test sva_map_cas $(RESULTS) $(FORMAL_BUILD)/sva_map/Vtb_sva_map +seed=5
	dv/bin/run_test sva_diesched_suspend $(RESULTS) \
	  $(FORMAL_BUILD)/sva_diesched/Vtb_sva_diesched +seed=9
