MAPC_FENCE_BUILD := $(BUILD)/unit_mapc_fence
UNIT_TARGETS += test-unit-mapc-fence
ALL_TESTS    += unit_mapc_fence
$(MAPC_FENCE_BUILD)/Vtb_mapc_fence: $(COMMON_RTL) rtl/aqf_mapc_fence.sv dv/unit/mapc_fence/tb_mapc_fence.sv
	$(VSIM) -Irtl -Mdir $(MAPC_FENCE_BUILD) -o Vtb_mapc_fence --top-module tb_mapc_fence $(COMMON_RTL) rtl/aqf_mapc_fence.sv dv/unit/mapc_fence/tb_mapc_fence.sv
test-unit-mapc-fence: $(MAPC_FENCE_BUILD)/Vtb_mapc_fence
	dv/bin/run_test unit_mapc_fence $(RESULTS) $(MAPC_FENCE_BUILD)/Vtb_mapc_fence +seed=3
