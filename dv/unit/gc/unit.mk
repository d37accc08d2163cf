GC_BUILD := $(BUILD)/unit_gc
GC_RTL   := rtl/aqf_gc_pkg.sv rtl/aqf_gc_walk.sv rtl/aqf_gc_slots.sv rtl/aqf_gc_credit.sv \
            rtl/aqf_gc_fence.sv rtl/aqf_gc_sweep.sv rtl/aqf_gc_check.sv rtl/aqf_gc_bufport.sv rtl/aqf_gc_scrub.sv \
            rtl/aqf_gc_request.sv rtl/aqf_gc_map.sv rtl/aqf_gc_victim.sv rtl/aqf_gc.sv
UNIT_TARGETS += test-unit-gc
ALL_TESTS    += unit_gc_directed unit_gc_random
$(GC_BUILD)/Vtb_gc: $(COMMON_RTL) $(wildcard rtl/aqf_gc*.sv) dv/unit/gc/tb_gc.sv
	$(VSIM) $(SMALL_GEOMETRY) -Irtl -Mdir $(GC_BUILD) -o Vtb_gc --top-module tb_gc $(COMMON_RTL) $(GC_RTL) dv/unit/gc/tb_gc.sv
test-unit-gc: $(GC_BUILD)/Vtb_gc
	dv/bin/run_test unit_gc_directed $(RESULTS) $(GC_BUILD)/Vtb_gc +test=directed +seed=1
	dv/bin/run_test unit_gc_random $(RESULTS) $(GC_BUILD)/Vtb_gc +test=random +seed=7
# Map victim context of variant /C
GC_MAP_BUILD    := $(BUILD)/unit_gc_map
GC_MAP_GEOMETRY := +define+AQF_VARIANT_C +define+AQF_CHANNELS=2 +define+AQF_DIES_PER_CHANNEL=2 \
                   +define+AQF_PLANES=2 +define+AQF_PAGES_PER_BLOCK=16 +define+AQF_SUPERBLOCKS=64
UNIT_TARGETS += test-unit-gc-map
ALL_TESTS    += unit_gc_map
$(GC_MAP_BUILD)/Vtb_gc_map: $(COMMON_RTL) $(wildcard rtl/aqf_gc*.sv) dv/unit/gc/tb_gc_map.sv
	$(VSIM) $(GC_MAP_GEOMETRY) -Irtl -Mdir $(GC_MAP_BUILD) -o Vtb_gc_map --top-module tb_gc_map $(COMMON_RTL) $(GC_RTL) dv/unit/gc/tb_gc_map.sv
test-unit-gc-map: $(GC_MAP_BUILD)/Vtb_gc_map
	dv/bin/run_test unit_gc_map $(RESULTS) $(GC_MAP_BUILD)/Vtb_gc_map +seed=5
