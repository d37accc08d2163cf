ERRHDL_BUILD := $(BUILD)/unit_errhdl
ERRHDL_RTL   := rtl/aqf_errhdl_log.sv rtl/aqf_errhdl.sv
UNIT_TARGETS += test-unit-errhdl
ALL_TESTS    += unit_errhdl_directed unit_errhdl_random
$(ERRHDL_BUILD)/Vtb_errhdl: $(COMMON_RTL) $(ERRHDL_RTL) dv/unit/errhdl/tb_errhdl.sv
	$(VSIM) $(SMALL_GEOMETRY) -Irtl -Mdir $(ERRHDL_BUILD) -o Vtb_errhdl --top-module tb_errhdl $(COMMON_RTL) $(ERRHDL_RTL) dv/unit/errhdl/tb_errhdl.sv
test-unit-errhdl: $(ERRHDL_BUILD)/Vtb_errhdl
	dv/bin/run_test unit_errhdl_directed $(RESULTS) $(ERRHDL_BUILD)/Vtb_errhdl +test=directed +seed=1
	dv/bin/run_test unit_errhdl_random $(RESULTS) $(ERRHDL_BUILD)/Vtb_errhdl +test=random +seed=5
