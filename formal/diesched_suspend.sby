# Die scheduler at its smallest size. Bounded model check to 30 cycles and
# covers to 34 cycles from reset, no unbounded proof. See doc/formal.rst.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 34
timeout 600
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -D FORMAL -D AQF_CHANNELS=2 -D AQF_DIES_PER_CHANNEL=2 -D AQF_PLANES=2 -D AQF_PAGES_PER_BLOCK=16 -D AQF_SUPERBLOCKS=32 -D AQF_MAP_SETS=2 -D AQF_DESCRIPTORS=8 -D AQF_MISS_SLOTS=4 -D AQF_WRITEBACK_LINES=2 -D AQF_MAP_WAITERS=16 -I . aqf_pkg.sv aqf_ram_macro_pkg.sv aqf_fifo.sv aqf_rr_arb.sv aqf_ram_1p.sv aqf_ram_2p_tiles.sv aqf_ram_2p.sv aqf_ram_2p_reg.sv aqf_ram_macro.sv aqf_regfile_macro.sv aqf_macro_models.sv aqf_diesched_pkg.sv aqf_diesched_pool.sv aqf_diesched_lists.sv aqf_diesched_die.sv aqf_diesched_chan.sv aqf_diesched.sv aqf_formal_diesched.sv --top aqf_formal_diesched
cover: read_slang -D FORMAL -D AQF_CHANNELS=2 -D AQF_DIES_PER_CHANNEL=2 -D AQF_PLANES=2 -D AQF_PAGES_PER_BLOCK=16 -D AQF_SUPERBLOCKS=32 -D AQF_MAP_SETS=2 -D AQF_DESCRIPTORS=8 -D AQF_MISS_SLOTS=4 -D AQF_WRITEBACK_LINES=2 -D AQF_MAP_WAITERS=16 -I . aqf_pkg.sv aqf_ram_macro_pkg.sv aqf_fifo.sv aqf_rr_arb.sv aqf_ram_1p.sv aqf_ram_2p_tiles.sv aqf_ram_2p.sv aqf_ram_2p_reg.sv aqf_ram_macro.sv aqf_regfile_macro.sv aqf_macro_models.sv aqf_diesched_pkg.sv aqf_diesched_pool.sv aqf_diesched_lists.sv aqf_diesched_die.sv aqf_diesched_chan.sv aqf_diesched.sv aqf_formal_diesched.sv --top aqf_formal_diesched
prep -top aqf_formal_diesched

[files]
../rtl/aqf_pkg.sv
../rtl/aqf_ram_macro_pkg.sv
../rtl/aqf_fifo.sv
../rtl/aqf_rr_arb.sv
../rtl/aqf_ram_1p.sv
../rtl/aqf_ram_2p_tiles.sv
../rtl/aqf_ram_2p.sv
../rtl/aqf_ram_2p_reg.sv
../rtl/aqf_ram_macro.sv
../rtl/aqf_regfile_macro.sv
../rtl/aqf_assert.svh
../dv/macros/aqf_macro_models.sv
../rtl/aqf_diesched_pkg.sv
../rtl/aqf_diesched_pool.sv
../rtl/aqf_diesched_lists.sv
../rtl/aqf_diesched_die.sv
../rtl/aqf_diesched_chan.sv
../rtl/aqf_diesched.sv
aqf_formal_diesched.sv
