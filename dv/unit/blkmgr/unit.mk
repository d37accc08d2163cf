BLKMGR_BUILD := $(BUILD)/unit_blkmgr
BLKMGR_RTL   := rtl/aqf_blkmgr_pkg.sv rtl/aqf_mintree.sv rtl/aqf_blkmgr_fifo.sv \
                rtl/aqf_blkmgr_update.sv rtl/aqf_blkmgr_erase.sv rtl/aqf_blkmgr_victim_out.sv \
                rtl/aqf_blkmgr_victim.sv rtl/aqf_blkmgr_map.sv rtl/aqf_blkmgr_retired.sv \
                rtl/aqf_blkmgr_pipe.sv rtl/aqf_blkmgr_issue.sv rtl/aqf_blkmgr.sv
UNIT_TARGETS += test-unit-blkmgr
ALL_TESTS    += unit_blkmgr_directed unit_blkmgr_random unit_blkmgr_back_to_back
$(BLKMGR_BUILD)/Vtb_blkmgr: $(COMMON_RTL) $(BLKMGR_RTL) dv/unit/blkmgr/tb_blkmgr.sv
	$(VSIM) $(SMALL_GEOMETRY) -Irtl -Mdir $(BLKMGR_BUILD) -o Vtb_blkmgr --top-module tb_blkmgr $(COMMON_RTL) $(BLKMGR_RTL) dv/unit/blkmgr/tb_blkmgr.sv
test-unit-blkmgr: $(BLKMGR_BUILD)/Vtb_blkmgr
	dv/bin/run_test unit_blkmgr_directed $(RESULTS) $(BLKMGR_BUILD)/Vtb_blkmgr +test=directed +seed=3
	dv/bin/run_test unit_blkmgr_random $(RESULTS) $(BLKMGR_BUILD)/Vtb_blkmgr +test=random +seed=17
	dv/bin/run_test unit_blkmgr_back_to_back $(RESULTS) $(BLKMGR_BUILD)/Vtb_blkmgr +test=back_to_back +seed=5
# Map superblocks of variant /C
BLKMGR_MAP_BUILD := $(BUILD)/unit_blkmgr_map
UNIT_TARGETS += test-unit-blkmgr-map
ALL_TESTS    += unit_blkmgr_map
$(BLKMGR_MAP_BUILD)/Vtb_blkmgr_map: $(COMMON_RTL) $(BLKMGR_RTL) dv/unit/blkmgr/tb_blkmgr_map.sv
	$(VSIM) $(SMALL_GEOMETRY) +define+AQF_VARIANT_C -Irtl -Mdir $(BLKMGR_MAP_BUILD) -o Vtb_blkmgr_map --top-module tb_blkmgr_map $(COMMON_RTL) $(BLKMGR_RTL) dv/unit/blkmgr/tb_blkmgr_map.sv
test-unit-blkmgr-map: $(BLKMGR_MAP_BUILD)/Vtb_blkmgr_map
	dv/bin/run_test unit_blkmgr_map $(RESULTS) $(BLKMGR_MAP_BUILD)/Vtb_blkmgr_map
