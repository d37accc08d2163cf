DIESCHED_BUILD   := $(BUILD)/unit_diesched
DIESCHED_C_BUILD := $(BUILD)/unit_diesched_c
DIESCHED_RTL     := rtl/aqf_diesched_pkg.sv rtl/aqf_diesched_pool.sv rtl/aqf_diesched_lists.sv \
                    rtl/aqf_diesched_die.sv rtl/aqf_diesched_chan.sv rtl/aqf_diesched.sv
UNIT_TARGETS     += test-unit-diesched
ALL_TESTS        += unit_diesched_directed unit_diesched_random
ALL_TESTS        += unit_diesched_every
ALL_TESTS        += unit_diesched_reserve
ALL_TESTS        += unit_diesched_map_share
$(DIESCHED_BUILD)/Vtb_diesched: $(COMMON_RTL) $(DIESCHED_RTL) $(wildcard dv/unit/diesched/*.sv)
	$(VSIM) $(SMALL_GEOMETRY) -Irtl -Mdir $(DIESCHED_BUILD) -o Vtb_diesched --top-module tb_diesched $(COMMON_RTL) $(DIESCHED_RTL) dv/unit/diesched/tb_diesched.sv
$(DIESCHED_C_BUILD)/Vtb_diesched: $(COMMON_RTL) $(DIESCHED_RTL) $(wildcard dv/unit/diesched/*.sv)
	$(VSIM) $(SMALL_GEOMETRY) +define+AQF_VARIANT_C -Irtl -Mdir $(DIESCHED_C_BUILD) -o Vtb_diesched --top-module tb_diesched $(COMMON_RTL) $(DIESCHED_RTL) dv/unit/diesched/tb_diesched.sv
test-unit-diesched: $(DIESCHED_BUILD)/Vtb_diesched $(DIESCHED_C_BUILD)/Vtb_diesched
	dv/bin/run_test unit_diesched_directed $(RESULTS) $(DIESCHED_BUILD)/Vtb_diesched +test=directed +seed=1
	dv/bin/run_test unit_diesched_random $(RESULTS) $(DIESCHED_BUILD)/Vtb_diesched +test=random +seed=7
	dv/bin/run_test unit_diesched_every $(RESULTS) $(DIESCHED_BUILD)/Vtb_diesched +test=every +seed=5
	dv/bin/run_test unit_diesched_reserve $(RESULTS) $(DIESCHED_BUILD)/Vtb_diesched +test=host_reserve +seed=3
	dv/bin/run_test unit_diesched_map_share $(RESULTS) $(DIESCHED_C_BUILD)/Vtb_diesched +test=map_share +seed=11
