# Register tests, NAME:SEED:PLUSARGS

REGS_TESTS_SMALL := \
  regs_reset_values:1:+max_cycles=300000,+quiet \
  regs_rw:1:+max_cycles=1000000,+quiet \
  regs_counters:1:+max_cycles=6000000,+quiet,+tprog=600,+tbers=2000 \
  regs_irq:1:+max_cycles=1500000,+quiet \
  regs_indirect:1:+max_cycles=3000000,+quiet,+axi_stall=20 \
  regs_reset:1:+max_cycles=3000000,+quiet,+axi_stall=20 \
  regs_header:1:+max_cycles=300000,+quiet

TOP_TESTS_SMALL += $(REGS_TESTS_SMALL)

# The header check is C called through DPI, built into the small build
REGS_DPI_FLAGS := +define+AQF_REGS_DPI dv/tests/aqf_regs_dpi.c

$(TB_SMALL_BUILD)/Vtb_top: dv/tests/aqf_regs_dpi.c sw/aqf_regs.h

# The register tests are compiled through run_regs_test from dispatch.svh.
# Until dispatch.svh and tests.svh call and include them, test-top-regs
# builds with copies that have the hook added.
REGS_HOOK_DIR := $(TB_BUILD)/regs_hook
REGS_BUILD    := $(TB_BUILD)/regs_small

$(REGS_HOOK_DIR)/dispatch.svh: dv/tests/dispatch.svh dv/tests/tests.svh
	mkdir -p $(REGS_HOOK_DIR)
	cp dv/tests/tests.svh $(REGS_HOOK_DIR)/tests.svh
	cp dv/tests/dispatch.svh $(REGS_HOOK_DIR)/dispatch.svh
	grep -q aqf_tests_regs.svh dv/tests/tests.svh || \
	  printf '`include "aqf_tests_regs.svh"\n`include "dispatch_regs.svh"\n' >> \
	  $(REGS_HOOK_DIR)/tests.svh
	grep -q run_regs_test dv/tests/dispatch.svh || \
	  sed -i 's/^\( *\)default: error(\(.*\));$$/\1default: begin\n\1  bit regs_found;\n\1  run_regs_test(name, regs_found);\n\1  if (!regs_found) error(\2);\n\1end/' \
	  $(REGS_HOOK_DIR)/dispatch.svh
	grep -q run_regs_test $(REGS_HOOK_DIR)/dispatch.svh

$(REGS_BUILD)/Vtb_top: $(TB_DEPS) $(REGS_HOOK_DIR)/dispatch.svh dv/tests/aqf_regs_dpi.c sw/aqf_regs.h
	$(VSIM) $(SMALL_GEOMETRY) -I$(REGS_HOOK_DIR) $(TB_FLAGS) $(REGS_DPI_FLAGS) -Mdir $(REGS_BUILD) \
	  -f $(RTL_D_F) $(MACRO_SIM) $(TB_SOURCES)

.PHONY: test-top-regs

test-top-regs: $(REGS_BUILD)/Vtb_top
	$(foreach t,$(REGS_TESTS_SMALL),$(call tb_run,$(t),small,$(REGS_BUILD)/Vtb_top)) true
