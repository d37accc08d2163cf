+define+AQF_VARIANT_C
+incdir+rtl
rtl/aqf_pkg.sv
rtl/aqf_diesched_pkg.sv
rtl/aqf_map_pkg.sv
rtl/aqf_mapc_pkg.sv
rtl/aqf_gc_pkg.sv
rtl/aqf_blkmgr_pkg.sv
rtl/aqf_ram_macro_pkg.sv
rtl/aqf_regs_pkg.sv
rtl/aqf_rst_sync.sv
rtl/aqf_fifo.sv
rtl/aqf_rr_arb.sv
rtl/aqf_ram_1p.sv
rtl/aqf_ram_2p_tiles.sv
rtl/aqf_ram_2p.sv
rtl/aqf_ram_2p_reg.sv
rtl/aqf_ram_macro.sv
rtl/aqf_regfile_macro.sv
rtl/aqf_regs_wa.sv
rtl/aqf_regs_count.sv
rtl/aqf_regs_tbl_window.sv
rtl/aqf_regs_map_window.sv
rtl/aqf_regs_dir_window.sv
rtl/aqf_regs.sv
rtl/aqf_hazard_count.sv
rtl/aqf_hazard.sv
rtl/aqf_intake_pick.sv
rtl/aqf_intake_split.sv
rtl/aqf_intake_bank.sv
rtl/aqf_intake_queue.sv
rtl/aqf_intake_pairing.sv
rtl/aqf_intake_write.sv
rtl/aqf_intake_done.sv
rtl/aqf_intake.sv
rtl/aqf_mapc_dir.sv
rtl/aqf_mapc_cand.sv
rtl/aqf_mapc_victim.sv
rtl/aqf_mapc_match.sv
rtl/aqf_mapc_cache.sv
rtl/aqf_mapc_data.sv
rtl/aqf_mapc_exec.sv
rtl/aqf_mapc_miss.sv
rtl/aqf_mapc_load.sv
rtl/aqf_mapc_copy.sv
rtl/aqf_mapc_wb.sv
rtl/aqf_mapc_ports.sv
rtl/aqf_mapc_issue.sv
rtl/aqf_mapc_fence.sv
rtl/aqf_mapc_front.sv
rtl/aqf_mapc_fetch.sv
rtl/aqf_map_nand.sv
rtl/aqf_rdroute.sv
rtl/aqf_alloc_pkg.sv
rtl/aqf_alloc_clear.sv
rtl/aqf_alloc_push.sv
rtl/aqf_alloc_pick.sv
rtl/aqf_alloc_item.sv
rtl/aqf_alloc_place.sv
rtl/aqf_alloc_store.sv
rtl/aqf_alloc_lookup.sv
rtl/aqf_alloc_reissue.sv
rtl/aqf_alloc_take.sv
rtl/aqf_alloc_durable.sv
rtl/aqf_alloc_hold.sv
rtl/aqf_alloc_source.sv
rtl/aqf_alloc_match.sv
rtl/aqf_alloc_chan.sv
rtl/aqf_alloc_finish.sv
rtl/aqf_alloc_recover.sv
rtl/aqf_alloc_issue.sv
rtl/aqf_alloc_pend.sv
rtl/aqf_alloc_summary.sv
rtl/aqf_alloc_mappass.sv
rtl/aqf_alloc_cpl.sv
rtl/aqf_alloc.sv
rtl/aqf_blkmgr_fifo.sv
rtl/aqf_blkmgr_update.sv
rtl/aqf_blkmgr_erase.sv
rtl/aqf_mintree.sv
rtl/aqf_blkmgr_victim_out.sv
rtl/aqf_blkmgr_victim.sv
rtl/aqf_blkmgr_map.sv
rtl/aqf_blkmgr_retired.sv
rtl/aqf_blkmgr_pipe.sv
rtl/aqf_blkmgr_issue.sv
rtl/aqf_blkmgr.sv
rtl/aqf_gc_walk.sv
rtl/aqf_gc_slots.sv
rtl/aqf_gc_fence.sv
rtl/aqf_gc_sweep.sv
rtl/aqf_gc_check.sv
rtl/aqf_gc_bufport.sv
rtl/aqf_gc_scrub.sv
rtl/aqf_gc_credit.sv
rtl/aqf_gc_request.sv
rtl/aqf_gc_map.sv
rtl/aqf_gc_victim.sv
rtl/aqf_gc.sv
rtl/aqf_errhdl_log.sv
rtl/aqf_errhdl.sv
rtl/aqf_diesched_pool.sv
rtl/aqf_diesched_lists.sv
rtl/aqf_diesched_die.sv
rtl/aqf_diesched_chan.sv
rtl/aqf_diesched.sv
rtl/aqf_core_bufcmd.sv
rtl/aqf_core_map_share.sv
rtl/aqf_core_map_c.sv
rtl/aqf_core_erase_hold.sv
rtl/aqf_core_fatal_drop.sv
rtl/aqf_ftl_core.sv
rtl/aqf_ftl_c.sv
