MAPC_BUILD    := $(BUILD)/unit_mapc
MAPC_GEOMETRY := +define+AQF_VARIANT_C +define+AQF_CHANNELS=2 +define+AQF_DIES_PER_CHANNEL=2 \
                 +define+AQF_PLANES=2 +define+AQF_PAGES_PER_BLOCK=16 +define+AQF_SUPERBLOCKS=64 \
                 +define+AQF_SEGMENT_SETS=4 +define+AQF_SEGMENT_WAYS=2
MAPC_RTL      := rtl/aqf_mapc_pkg.sv rtl/aqf_mapc_dir.sv rtl/aqf_mapc_cand.sv rtl/aqf_mapc_victim.sv rtl/aqf_mapc_match.sv rtl/aqf_mapc_cache.sv rtl/aqf_mapc_data.sv \
                 rtl/aqf_mapc_exec.sv rtl/aqf_mapc_miss.sv rtl/aqf_mapc_load.sv rtl/aqf_mapc_copy.sv \
                 rtl/aqf_mapc_wb.sv rtl/aqf_mapc_ports.sv rtl/aqf_mapc_issue.sv rtl/aqf_mapc_fence.sv rtl/aqf_mapc_front.sv rtl/aqf_mapc_fetch.sv rtl/aqf_map_nand.sv
UNIT_TARGETS += test-unit-mapc
ALL_TESTS    += unit_mapc_directed unit_mapc_random unit_mapc_map_fail
$(MAPC_BUILD)/Vtb_mapc: $(COMMON_RTL) $(MAPC_RTL) $(wildcard dv/unit/mapc/*.sv)
	$(VSIM) $(MAPC_GEOMETRY) -Irtl -Mdir $(MAPC_BUILD) -o Vtb_mapc --top-module tb_mapc $(COMMON_RTL) $(MAPC_RTL) dv/unit/mapc/tb_mapc.sv
test-unit-mapc: $(MAPC_BUILD)/Vtb_mapc
	dv/bin/run_test unit_mapc_directed $(RESULTS) $(MAPC_BUILD)/Vtb_mapc +test=directed +seed=1
	dv/bin/run_test unit_mapc_random $(RESULTS) $(MAPC_BUILD)/Vtb_mapc +test=random +seed=7
	dv/bin/run_test unit_mapc_map_fail $(RESULTS) $(MAPC_BUILD)/Vtb_mapc +test=random +seed=7 \
	  +map_fail_pct=20
