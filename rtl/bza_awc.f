+incdir+rtl/include
rtl/bza_ram_1r1w.v
rtl/bza_fifo.v
rtl/bza_sync.v
rtl/bza_intake.v
rtl/bza_range_lock.v
rtl/bza_shadow_map.v
rtl/bza_prog_tracker.v
rtl/bza_commit_seq.v
rtl/bza_crc32c.v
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
