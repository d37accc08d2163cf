# Bounded model check to 20 cycles from reset, no unbounded proof
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 20
timeout 600
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D AQF_CHANNELS=2 -D AQF_DIES_PER_CHANNEL=2 -D AQF_PLANES=2 -D AQF_PAGES_PER_BLOCK=16 -D AQF_SUPERBLOCKS=32 -D AQF_MAP_SETS=2 -D AQF_DESCRIPTORS=8 -I . aqf_pkg.sv aqf_ram_macro_pkg.sv aqf_fifo.sv aqf_rr_arb.sv aqf_ram_1p.sv aqf_ram_2p.sv aqf_ram_macro.sv aqf_regfile_macro.sv aqf_macro_models.sv aqf_map_pkg.sv aqf_map_bank.sv aqf_map_wb.sv aqf_map_miss.sv aqf_map_pipe.sv aqf_map_dram.sv aqf_formal_map.sv --top aqf_formal_map
prep -top aqf_formal_map

[files]
../rtl/aqf_pkg.sv
../rtl/aqf_ram_macro_pkg.sv
../rtl/aqf_fifo.sv
../rtl/aqf_rr_arb.sv
../rtl/aqf_ram_1p.sv
../rtl/aqf_ram_2p.sv
../rtl/aqf_ram_macro.sv
../rtl/aqf_regfile_macro.sv
../rtl/aqf_assert.svh
../dv/macros/aqf_macro_models.sv
../rtl/aqf_map_pkg.sv
../rtl/aqf_map_bank.sv
../rtl/aqf_map_wb.sv
../rtl/aqf_map_miss.sv
../rtl/aqf_map_pipe.sv
../rtl/aqf_map_dram.sv
aqf_formal_map.sv
