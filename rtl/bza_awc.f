+incdir+rtl/include
rtl/bza_ram_1r1w.v
rtl/bza_fifo.v
rtl/bza_reg_slice.v
rtl/bza_sync.v
rtl/bza_intake.v
rtl/bza_rl_slot_table.v
rtl/bza_range_lock.v
rtl/bza_sm_free_list.v
rtl/bza_shadow_map.v
rtl/bza_pt_retire.v
rtl/bza_pt_slots.v
rtl/bza_prog_tracker.v
rtl/bza_cs_gc.v
rtl/bza_commit_seq.v
rtl/bza_crc32c.v
rtl/bza_rp_fetch.v
rtl/bza_rp_walk.v
rtl/bza_replay.v
rtl/bza_jw_build.v
rtl/bza_jw_release.v
rtl/bza_journal_wr.v
rtl/bza_ap_history.v
rtl/bza_ap_issue.v
rtl/bza_ap_complete.v
rtl/bza_apply.v
rtl/bza_l2p_read.v
rtl/bza_axi_port.v
rtl/bza_cpl_arb.v
rtl/bza_rel_arb.v
rtl/bza_pwr_ctl.v
rtl/bza_csr_errlog.v
rtl/bza_csr.v
rtl/bza_awc_top.v
