ALLOC_BUILD := $(BUILD)/unit_alloc
ALLOC_RTL   := rtl/aqf_alloc_pkg.sv rtl/aqf_alloc_store.sv rtl/aqf_alloc_lookup.sv \
               rtl/aqf_alloc_reissue.sv rtl/aqf_alloc_take.sv rtl/aqf_alloc_durable.sv rtl/aqf_alloc_hold.sv rtl/aqf_alloc_source.sv rtl/aqf_alloc_match.sv rtl/aqf_alloc_chan.sv rtl/aqf_alloc_finish.sv rtl/aqf_alloc_recover.sv rtl/aqf_alloc_issue.sv rtl/aqf_alloc_pend.sv rtl/aqf_alloc_mappass.sv rtl/aqf_alloc_cpl.sv \
               rtl/aqf_alloc_summary.sv rtl/aqf_alloc_clear.sv rtl/aqf_alloc_push.sv rtl/aqf_alloc_pick.sv rtl/aqf_alloc_item.sv rtl/aqf_alloc_place.sv rtl/aqf_alloc.sv
UNIT_TARGETS += test-unit-alloc
ALL_TESTS    += unit_alloc_directed unit_alloc_random unit_alloc_take
ALL_TESTS    += unit_alloc_port unit_alloc_cpl unit_alloc_sumfail unit_alloc_sumdefer
ALL_TESTS    += unit_alloc_copy_room
$(ALLOC_BUILD)/Vtb_alloc: $(COMMON_RTL) $(ALLOC_RTL) dv/unit/alloc/tb_alloc.sv
	$(VSIM) $(SMALL_GEOMETRY) -Irtl -Mdir $(ALLOC_BUILD) -o Vtb_alloc --top-module tb_alloc $(COMMON_RTL) $(ALLOC_RTL) dv/unit/alloc/tb_alloc.sv
test-unit-alloc: $(ALLOC_BUILD)/Vtb_alloc $(ALLOC_BUILD)_large/Vtb_alloc $(ALLOC_BUILD)_pool/Vtb_alloc \
                 $(ALLOC_BUILD)_fatal/Vtb_alloc_fatal
	dv/bin/run_test unit_alloc_directed $(RESULTS) $(ALLOC_BUILD)/Vtb_alloc +test=directed +seed=1
	dv/bin/run_test unit_alloc_random $(RESULTS) $(ALLOC_BUILD)/Vtb_alloc +test=random +seed=7
	dv/bin/run_test unit_alloc_take $(RESULTS) $(ALLOC_BUILD)/Vtb_alloc +test=take +seed=11
	dv/bin/run_test unit_alloc_large_block $(RESULTS) $(ALLOC_BUILD)_large/Vtb_alloc +test=random +seed=3
	dv/bin/run_test unit_alloc_pool $(RESULTS) $(ALLOC_BUILD)_pool/Vtb_alloc +test=pool +seed=4
	dv/bin/run_test unit_alloc_pool_full $(RESULTS) $(ALLOC_BUILD)_pool/Vtb_alloc +test=pool_full +seed=4
	dv/bin/run_test unit_alloc_port $(RESULTS) $(ALLOC_BUILD)/Vtb_alloc +test=port +seed=6
	dv/bin/run_test unit_alloc_cpl $(RESULTS) $(ALLOC_BUILD)/Vtb_alloc +test=cpl +seed=9
	dv/bin/run_test unit_alloc_sumfail $(RESULTS) $(ALLOC_BUILD)/Vtb_alloc +test=sumfail +seed=1
	dv/bin/run_test unit_alloc_sumdefer $(RESULTS) $(ALLOC_BUILD)/Vtb_alloc +test=sumdefer +seed=1
	dv/bin/run_test unit_alloc_copy_room $(RESULTS) $(ALLOC_BUILD)/Vtb_alloc +test=copy_room +seed=5
	dv/bin/run_test unit_alloc_fatal_flush $(RESULTS) $(ALLOC_BUILD)_fatal/Vtb_alloc_fatal +test=flush
	dv/bin/run_test unit_alloc_fatal_gc_request $(RESULTS) $(ALLOC_BUILD)_fatal/Vtb_alloc_fatal +test=gc_request
	dv/bin/run_test unit_alloc_fatal_gc_durable $(RESULTS) $(ALLOC_BUILD)_fatal/Vtb_alloc_fatal +test=gc_durable

# Blocks of 1,024 pages, so that a summary takes four handles as at full size
ALL_TESTS += unit_alloc_large_block
$(ALLOC_BUILD)_large/Vtb_alloc: $(COMMON_RTL) $(ALLOC_RTL) dv/unit/alloc/tb_alloc.sv
	$(VSIM) $(filter-out +define+AQF_PAGES_PER_BLOCK=16,$(SMALL_GEOMETRY)) +define+AQF_PAGES_PER_BLOCK=1024 -Irtl -Mdir $(ALLOC_BUILD)_large -o Vtb_alloc \
	  --top-module tb_alloc $(COMMON_RTL) $(ALLOC_RTL) dv/unit/alloc/tb_alloc.sv

RDROUTE_BUILD := $(BUILD)/unit_rdroute
UNIT_TARGETS  += test-unit-rdroute
ALL_TESTS     += unit_rdroute_random
$(RDROUTE_BUILD)/Vtb_rdroute: $(COMMON_RTL) rtl/aqf_rdroute.sv dv/unit/alloc/tb_rdroute.sv
	$(VSIM) $(SMALL_GEOMETRY) -Irtl -Mdir $(RDROUTE_BUILD) -o Vtb_rdroute --top-module tb_rdroute $(COMMON_RTL) rtl/aqf_rdroute.sv dv/unit/alloc/tb_rdroute.sv
test-unit-rdroute: $(RDROUTE_BUILD)/Vtb_rdroute
	dv/bin/run_test unit_rdroute_random $(RESULTS) $(RDROUTE_BUILD)/Vtb_rdroute +seed=3

# Four program slots a channel, so that the pool fills, with program fails
ALL_TESTS += unit_alloc_pool unit_alloc_pool_full
$(ALLOC_BUILD)_pool/Vtb_alloc: $(COMMON_RTL) $(ALLOC_RTL) dv/unit/alloc/tb_alloc.sv
	$(VSIM) $(SMALL_GEOMETRY) +define+AQF_POOL_SLOTS=4 -Irtl -Mdir $(ALLOC_BUILD)_pool -o Vtb_alloc \
	  --top-module tb_alloc $(COMMON_RTL) $(ALLOC_RTL) dv/unit/alloc/tb_alloc.sv

# Directed cases after a fatal AXI error
ALL_TESTS += unit_alloc_fatal_flush unit_alloc_fatal_gc_request unit_alloc_fatal_gc_durable
$(ALLOC_BUILD)_fatal/Vtb_alloc_fatal: $(COMMON_RTL) $(ALLOC_RTL) dv/unit/alloc/tb_alloc_fatal.sv
	$(VSIM) $(SMALL_GEOMETRY) -Irtl -Mdir $(ALLOC_BUILD)_fatal -o Vtb_alloc_fatal \
	  --top-module tb_alloc_fatal $(COMMON_RTL) $(ALLOC_RTL) dv/unit/alloc/tb_alloc_fatal.sv
