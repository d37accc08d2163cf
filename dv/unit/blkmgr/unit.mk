BLKMGR_BUILD := $(BUILD)/unit_blkmgr
BLKMGR_RTL   := rtl/aqf_blkmgr_pkg.sv rtl/aqf_mintree.sv rtl/aqf_blkmgr_fifo.sv \
                rtl/aqf_blkmgr_update.sv rtl/aqf_blkmgr_erase.sv rtl/aqf_blkmgr.sv
UNIT_TARGETS += test-unit-blkmgr
ALL_TESTS    += unit_blkmgr_directed unit_blkmgr_random
$(BLKMGR_BUILD)/Vtb_blkmgr: $(COMMON_RTL) $(BLKMGR_RTL) $(wildcard dv/unit/blkmgr/*.sv)
	$(VSIM) $(SMALL_GEOMETRY) -Irtl -Mdir $(BLKMGR_BUILD) -o Vtb_blkmgr --top-module tb_blkmgr $(COMMON_RTL) $(BLKMGR_RTL) dv/unit/blkmgr/tb_blkmgr.sv
test-unit-blkmgr: $(BLKMGR_BUILD)/Vtb_blkmgr
	dv/bin/run_test unit_blkmgr_directed $(RESULTS) $(BLKMGR_BUILD)/Vtb_blkmgr +test=directed +seed=3
	dv/bin/run_test unit_blkmgr_random $(RESULTS) $(BLKMGR_BUILD)/Vtb_blkmgr +test=random +seed=17
