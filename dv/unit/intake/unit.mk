INTAKE_BUILD := $(BUILD)/unit_intake
INTAKE_RTL   := rtl/aqf_intake_pick.sv rtl/aqf_intake_split.sv rtl/aqf_hazard_count.sv \
                rtl/aqf_hazard.sv rtl/aqf_intake_write.sv rtl/aqf_intake_done.sv rtl/aqf_intake.sv
UNIT_TARGETS += test-unit-intake
ALL_TESTS    += unit_intake_directed unit_intake_random

$(INTAKE_BUILD)/Vtb_intake: $(COMMON_RTL) $(INTAKE_RTL) $(wildcard dv/unit/intake/*.sv)
	mkdir -p $(INTAKE_BUILD)
	$(VSIM) $(SMALL_GEOMETRY) -Irtl -Mdir $(INTAKE_BUILD) -o Vtb_intake --top-module tb_intake \
	  $(COMMON_RTL) $(INTAKE_RTL) dv/unit/intake/tb_intake.sv

.PHONY: test-unit-intake
test-unit-intake: $(INTAKE_BUILD)/Vtb_intake
	dv/bin/run_test unit_intake_directed $(RESULTS) $(INTAKE_BUILD)/Vtb_intake +test=directed +seed=1 +verilator+rand+reset+2 +verilator+seed+1
	dv/bin/run_test unit_intake_random $(RESULTS) $(INTAKE_BUILD)/Vtb_intake +test=random +seed=7 +verilator+rand+reset+2 +verilator+seed+7
