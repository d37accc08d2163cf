MAP_BUILD := $(BUILD)/unit_map
MAP_RTL   := rtl/aqf_map_pkg.sv rtl/aqf_map_state.sv rtl/aqf_map_tags.sv rtl/aqf_map_bank.sv rtl/aqf_map_wb.sv rtl/aqf_map_miss.sv rtl/aqf_map_fill.sv \
             rtl/aqf_map_pipe.sv rtl/aqf_map_results.sv rtl/aqf_map_arb.sv rtl/aqf_map_dram.sv
UNIT_TARGETS += test-unit-map
ALL_TESTS    += unit_map_directed unit_map_random unit_map_random_2 unit_map_heavy \
                unit_map_two_writebacks unit_map_newest_copy unit_map_fill_over_write \
                unit_map_replay_order unit_map_busy_line unit_map_host_wait unit_map_host_wait_2 \
                unit_map_host_way unit_map_host_writeback \
                unit_map_errors \
                unit_map_axi_transient unit_map_axi_fatal unit_map_axi_rewrite
$(MAP_BUILD)/Vtb_map: $(COMMON_RTL) $(MAP_RTL) $(wildcard dv/unit/map/*.sv)
	$(VSIM) $(SMALL_GEOMETRY) -Irtl -Mdir $(MAP_BUILD) -o Vtb_map --top-module tb_map $(COMMON_RTL) $(MAP_RTL) dv/unit/map/tb_map.sv
test-unit-map: $(MAP_BUILD)/Vtb_map
	dv/bin/run_test unit_map_directed $(RESULTS) $(MAP_BUILD)/Vtb_map +test=directed +seed=1
	dv/bin/run_test unit_map_random $(RESULTS) $(MAP_BUILD)/Vtb_map +test=random +seed=7
	dv/bin/run_test unit_map_random_2 $(RESULTS) $(MAP_BUILD)/Vtb_map +test=random +seed=23
	dv/bin/run_test unit_map_heavy $(RESULTS) $(MAP_BUILD)/Vtb_map +test=random +heavy +seed=3
	dv/bin/run_test unit_map_two_writebacks $(RESULTS) $(MAP_BUILD)/Vtb_map +test=two_writebacks +seed=1
	dv/bin/run_test unit_map_newest_copy $(RESULTS) $(MAP_BUILD)/Vtb_map +test=newest_copy +seed=1
	dv/bin/run_test unit_map_fill_over_write $(RESULTS) $(MAP_BUILD)/Vtb_map +test=fill_over_write +seed=1
	dv/bin/run_test unit_map_replay_order $(RESULTS) $(MAP_BUILD)/Vtb_map +test=replay_order +seed=1
	dv/bin/run_test unit_map_busy_line $(RESULTS) $(MAP_BUILD)/Vtb_map +test=busy_line +seed=1
	dv/bin/run_test unit_map_host_wait $(RESULTS) $(MAP_BUILD)/Vtb_map +test=host_wait +seed=1
	dv/bin/run_test unit_map_host_wait_2 $(RESULTS) $(MAP_BUILD)/Vtb_map +test=host_wait +seed=2
	dv/bin/run_test unit_map_host_way $(RESULTS) $(MAP_BUILD)/Vtb_map +test=host_way +seed=1
	dv/bin/run_test unit_map_host_writeback $(RESULTS) $(MAP_BUILD)/Vtb_map +test=host_writeback +seed=1
	dv/bin/run_test unit_map_errors $(RESULTS) $(MAP_BUILD)/Vtb_map +test=errors +seed=11
	dv/bin/run_test unit_map_axi_transient $(RESULTS) $(MAP_BUILD)/Vtb_map +test=axi_transient +seed=1
	dv/bin/run_test unit_map_axi_fatal $(RESULTS) $(MAP_BUILD)/Vtb_map +test=axi_fatal +seed=1
	dv/bin/run_test unit_map_axi_rewrite $(RESULTS) $(MAP_BUILD)/Vtb_map +test=axi_rewrite +seed=1
