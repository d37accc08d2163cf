INTAKE_BUILD := $(BUILD)/unit_intake
INTAKE_RTL   := rtl/aqf_intake_pick.sv rtl/aqf_intake_split.sv rtl/aqf_intake_bank.sv \
                rtl/aqf_intake_queue.sv rtl/aqf_intake_pairing.sv rtl/aqf_hazard_count.sv \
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

# Ordering tests of the hazard table against their own model
HAZARD_BUILD := $(BUILD)/unit_hazard
UNIT_TARGETS += test-unit-hazard
ALL_TESTS    += unit_hazard_pairs unit_hazard_long_hold unit_hazard_tag_reuse unit_hazard_random

$(HAZARD_BUILD)/Vtb_hazard_order: $(COMMON_RTL) $(INTAKE_RTL) dv/unit/intake/tb_hazard_order.sv
	mkdir -p $(HAZARD_BUILD)
	$(VSIM) $(SMALL_GEOMETRY) -Irtl -Mdir $(HAZARD_BUILD) -o Vtb_hazard_order \
	  --top-module tb_hazard_order $(COMMON_RTL) $(INTAKE_RTL) dv/unit/intake/tb_hazard_order.sv

.PHONY: test-unit-hazard
test-unit-hazard: $(HAZARD_BUILD)/Vtb_hazard_order
	$(foreach t,pairs long_hold tag_reuse random,dv/bin/run_test unit_hazard_$(t) $(RESULTS) \
	  $(HAZARD_BUILD)/Vtb_hazard_order +test=$(t) +seed=3 +verilator+rand+reset+2 \
	  +verilator+seed+3;) true
