# Elaboration check of one shipped build: no latch, no combinational loop,
# no undriven or multiply driven net. The RAM macros are black boxes read
# from their Liberty files.
yosys -import

set top      $::env(ELAB_TOP)
set filelist $::env(ELAB_FILELIST)
set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

foreach lib [glob $platform/fakeram*.lib $platform/fakeregfile*.lib] {
  read_liberty -lib $lib
}

read_slang -f $filelist -D SYNTHESIS --top $top
hierarchy -check -top $top
proc
flatten
opt_clean

# Latches left after proc are unintended: every storage element is a flop
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
stat
