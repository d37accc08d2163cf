# Register tests, NAME:SEED:PLUSARGS

REGS_TESTS_SMALL := \
  regs_reset_values:1:+max_cycles=300000,+quiet \
  regs_rw:1:+max_cycles=1000000,+quiet \
  regs_counters:1:+max_cycles=6000000,+quiet,+tprog=600,+tbers=2000 \
  regs_irq:1:+max_cycles=1500000,+quiet \
  regs_errlog:1:+max_cycles=1500000,+quiet \
  regs_indirect:1:+max_cycles=3000000,+quiet,+axi_stall=20 \
  regs_reset:1:+max_cycles=3000000,+quiet,+axi_stall=20 \
  regs_header:1:+max_cycles=300000,+quiet

TOP_TESTS_SMALL += $(REGS_TESTS_SMALL)

# The header check is C called through DPI, built into the small build
REGS_DPI_FLAGS := +define+AQF_REGS_DPI dv/tests/aqf_regs_dpi.c

$(TB_SMALL_BUILD)/Vtb_top: dv/tests/aqf_regs_dpi.c sw/aqf_regs.h
