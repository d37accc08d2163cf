# Top-level test lists, NAME:SEED:PLUSARGS with plusargs joined by commas

TOP_TESTS_SMALL := \
  smoke:1:+max_cycles=300000 \
  rw_random:1:+max_cycles=2000000 \
  rw_random:2:+max_cycles=2000000,+cpl_stall=30,+buf_stall=30,+fcmd_stall=30 \
  rw_random:3:+max_cycles=2000000,+cpl_stall=10,+buf_stall=50,+fcmd_stall=20,+axi_stall=30,+host_idle=20 \
  overlap:1:+max_cycles=600000 \
  buffer_hit:1:+max_cycles=600000 \
  pad_timeout:1:+max_cycles=200000 \
  flush:1:+max_cycles=800000,+cpl_stall=20 \
  trim:1:+max_cycles=500000 \
  unmapped:1:+max_cycles=200000 \
  aborted:1:+max_cycles=300000 \
  uncorrectable:1:+max_cycles=300000 \
  axi_latency:1:+max_cycles=2000000,+axi_stall=30,+cpl_stall=20,+buf_stall=20 \
  reset_mid_traffic:1:+max_cycles=2000000,+axi_stall=20 \
  reset_sequencer:1:+max_cycles=2000000,+tsusp=50

TOP_TESTS_PERF := \
  latency_hit:1:+max_cycles=500000,+quiet \
  latency_miss:1:+max_cycles=1500000,+quiet \
  read_rate:1:+max_cycles=2000000,+quiet,+tr=1500

# Self-test of the reference model against hand-worked answers
REF_SELFTEST_DIR := $(BUILD)/ref/selftest
REF_SELFTEST_SRC := rtl/aqf_pkg.sv dv/ref/aqf_ref_pkg.sv dv/ref/aqf_ref_selftest.sv

$(REF_SELFTEST_DIR)/selftest: $(REF_SELFTEST_SRC) dv/ref/aqf_ref_model.sv dv/ref/aqf_invariants.sv \
                             dv/ref/aqf_ref_greedy.sv
	mkdir -p $(REF_SELFTEST_DIR)
	$(VSIM) $(SMALL_GEOMETRY) -Idv/ref --top-module aqf_ref_selftest --Mdir $(REF_SELFTEST_DIR) \
	  -o selftest $(REF_SELFTEST_SRC)

.PHONY: ref-selftest
ref-selftest: $(REF_SELFTEST_DIR)/selftest
	dv/bin/run_test ref_selftest $(RESULTS) $(REF_SELFTEST_DIR)/selftest

UNIT_TARGETS += ref-selftest
ALL_TESTS += ref_selftest
