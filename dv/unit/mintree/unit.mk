MINTREE_BUILD := $(BUILD)/unit_mintree
UNIT_TARGETS  += test-unit-mintree
ALL_TESTS     += unit_mintree_random
$(MINTREE_BUILD)/Vtb_mintree: $(COMMON_RTL) rtl/aqf_blkmgr_pkg.sv rtl/aqf_mintree.sv $(wildcard dv/unit/mintree/*.sv)
	$(VSIM) $(SMALL_GEOMETRY) -Irtl -Mdir $(MINTREE_BUILD) -o Vtb_mintree --top-module tb_mintree $(COMMON_RTL) rtl/aqf_blkmgr_pkg.sv rtl/aqf_mintree.sv dv/unit/mintree/tb_mintree.sv
test-unit-mintree: $(MINTREE_BUILD)/Vtb_mintree
	dv/bin/run_test unit_mintree_random $(RESULTS) $(MINTREE_BUILD)/Vtb_mintree +test=random +seed=11
