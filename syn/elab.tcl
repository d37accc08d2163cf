# Elaboration check of one shipped build: no latch, no combinational loop,
# no undriven or multiply driven net. The RAM macros are black boxes read
# from their Liberty files.

set top      $::env(ELAB_TOP)
set filelist $::env(ELAB_FILELIST)
set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

foreach lib [glob $platform/fakeram*.lib $platform/fakeregfile*.lib] {
  yosys read_liberty -lib $lib
}

yosys read_slang -f $filelist -D SYNTHESIS --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# Latches left after proc are unintended: every storage element is a flop
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys stat
