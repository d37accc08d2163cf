# Map engine /D at its smallest size. Bounded model check to 22 cycles
# from reset and one cover task per goal, no unbounded proof.
# See doc/formal.rst.
[tasks]
bmc
cover_applied
cover_refused
cover_results
cover_replay

[options]
bmc: mode bmc
bmc: depth 22
cover_applied: mode cover
cover_applied: depth 12
cover_refused: mode cover
cover_refused: depth 12
cover_results: mode cover
cover_results: depth 20
cover_replay: mode cover
cover_replay: depth 22
timeout 600
vcd_sim on

[engines]
smtbmc --nomem bitwuzla

[script]
cover_applied: read_slang -D AQF_COVER_APPLIED -D FORMAL -D AQF_CHANNELS=2 -D AQF_DIES_PER_CHANNEL=2 -D AQF_PLANES=2 -D AQF_PAGES_PER_BLOCK=16 -D AQF_SUPERBLOCKS=32 -D AQF_MAP_SETS=2 -D AQF_DESCRIPTORS=8 -D AQF_MISS_SLOTS=4 -D AQF_WRITEBACK_LINES=2 -D AQF_MAP_WAITERS=16 -G EntryBits=2 -G FreeOtherEntries=0 -G NarrowLpns=1 -I . aqf_pkg.sv aqf_ram_macro_pkg.sv aqf_fifo.sv aqf_rr_arb.sv aqf_ram_1p.sv aqf_ram_2p_tiles.sv aqf_ram_2p.sv aqf_ram_2p_reg.sv aqf_ram_macro.sv aqf_regfile_macro.sv aqf_macro_models.sv aqf_map_pkg.sv aqf_map_state.sv aqf_map_tags.sv aqf_map_bank.sv aqf_map_wb.sv aqf_map_miss.sv aqf_map_fill.sv aqf_map_pipe.sv aqf_map_results.sv aqf_map_arb.sv aqf_map_dram.sv aqf_formal_map.sv --top aqf_formal_map
cover_refused: read_slang -D AQF_COVER_REFUSED -D FORMAL -D AQF_CHANNELS=2 -D AQF_DIES_PER_CHANNEL=2 -D AQF_PLANES=2 -D AQF_PAGES_PER_BLOCK=16 -D AQF_SUPERBLOCKS=32 -D AQF_MAP_SETS=2 -D AQF_DESCRIPTORS=8 -D AQF_MISS_SLOTS=4 -D AQF_WRITEBACK_LINES=2 -D AQF_MAP_WAITERS=16 -G EntryBits=2 -G FreeOtherEntries=0 -G NarrowLpns=1 -I . aqf_pkg.sv aqf_ram_macro_pkg.sv aqf_fifo.sv aqf_rr_arb.sv aqf_ram_1p.sv aqf_ram_2p_tiles.sv aqf_ram_2p.sv aqf_ram_2p_reg.sv aqf_ram_macro.sv aqf_regfile_macro.sv aqf_macro_models.sv aqf_map_pkg.sv aqf_map_state.sv aqf_map_tags.sv aqf_map_bank.sv aqf_map_wb.sv aqf_map_miss.sv aqf_map_fill.sv aqf_map_pipe.sv aqf_map_results.sv aqf_map_arb.sv aqf_map_dram.sv aqf_formal_map.sv --top aqf_formal_map
cover_results: read_slang -D AQF_COVER_RESULTS -D FORMAL -D AQF_CHANNELS=2 -D AQF_DIES_PER_CHANNEL=2 -D AQF_PLANES=2 -D AQF_PAGES_PER_BLOCK=16 -D AQF_SUPERBLOCKS=32 -D AQF_MAP_SETS=2 -D AQF_DESCRIPTORS=8 -D AQF_MISS_SLOTS=4 -D AQF_WRITEBACK_LINES=2 -D AQF_MAP_WAITERS=16 -G EntryBits=2 -G FreeOtherEntries=0 -G NarrowLpns=1 -I . aqf_pkg.sv aqf_ram_macro_pkg.sv aqf_fifo.sv aqf_rr_arb.sv aqf_ram_1p.sv aqf_ram_2p_tiles.sv aqf_ram_2p.sv aqf_ram_2p_reg.sv aqf_ram_macro.sv aqf_regfile_macro.sv aqf_macro_models.sv aqf_map_pkg.sv aqf_map_state.sv aqf_map_tags.sv aqf_map_bank.sv aqf_map_wb.sv aqf_map_miss.sv aqf_map_fill.sv aqf_map_pipe.sv aqf_map_results.sv aqf_map_arb.sv aqf_map_dram.sv aqf_formal_map.sv --top aqf_formal_map
cover_replay: read_slang -D AQF_COVER_REPLAY -D FORMAL -D AQF_CHANNELS=2 -D AQF_DIES_PER_CHANNEL=2 -D AQF_PLANES=2 -D AQF_PAGES_PER_BLOCK=16 -D AQF_SUPERBLOCKS=32 -D AQF_MAP_SETS=2 -D AQF_DESCRIPTORS=8 -D AQF_MISS_SLOTS=4 -D AQF_WRITEBACK_LINES=2 -D AQF_MAP_WAITERS=16 -G EntryBits=2 -G FreeOtherEntries=0 -G NarrowLpns=1 -I . aqf_pkg.sv aqf_ram_macro_pkg.sv aqf_fifo.sv aqf_rr_arb.sv aqf_ram_1p.sv aqf_ram_2p_tiles.sv aqf_ram_2p.sv aqf_ram_2p_reg.sv aqf_ram_macro.sv aqf_regfile_macro.sv aqf_macro_models.sv aqf_map_pkg.sv aqf_map_state.sv aqf_map_tags.sv aqf_map_bank.sv aqf_map_wb.sv aqf_map_miss.sv aqf_map_fill.sv aqf_map_pipe.sv aqf_map_results.sv aqf_map_arb.sv aqf_map_dram.sv aqf_formal_map.sv --top aqf_formal_map
bmc: read_slang -D FORMAL -D AQF_CHANNELS=2 -D AQF_DIES_PER_CHANNEL=2 -D AQF_PLANES=2 -D AQF_PAGES_PER_BLOCK=16 -D AQF_SUPERBLOCKS=32 -D AQF_MAP_SETS=2 -D AQF_DESCRIPTORS=8 -D AQF_MISS_SLOTS=4 -D AQF_WRITEBACK_LINES=2 -D AQF_MAP_WAITERS=16 -G EntryBits=2 -G FreeOtherEntries=0 -G NarrowLpns=1 -I . aqf_pkg.sv aqf_ram_macro_pkg.sv aqf_fifo.sv aqf_rr_arb.sv aqf_ram_1p.sv aqf_ram_2p_tiles.sv aqf_ram_2p.sv aqf_ram_2p_reg.sv aqf_ram_macro.sv aqf_regfile_macro.sv aqf_macro_models.sv aqf_map_pkg.sv aqf_map_state.sv aqf_map_tags.sv aqf_map_bank.sv aqf_map_wb.sv aqf_map_miss.sv aqf_map_fill.sv aqf_map_pipe.sv aqf_map_results.sv aqf_map_arb.sv aqf_map_dram.sv aqf_formal_map.sv --top aqf_formal_map
prep -top aqf_formal_map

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
../rtl/aqf_map_pkg.sv
../rtl/aqf_map_state.sv
../rtl/aqf_map_tags.sv
../rtl/aqf_map_bank.sv
../rtl/aqf_map_wb.sv
../rtl/aqf_map_miss.sv
../rtl/aqf_map_fill.sv
../rtl/aqf_map_pipe.sv
../rtl/aqf_map_results.sv
../rtl/aqf_map_arb.sv
../rtl/aqf_map_dram.sv
aqf_formal_map.sv
