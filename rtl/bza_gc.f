+incdir+rtl/include
rtl/bza_ram_1r1w.v
rtl/bza_fifo.v
rtl/bza_reg_slice.v
rtl/bza_sync.v
rtl/bza_gc_table_arb.v
rtl/bza_gc_table_errq.v
rtl/bza_gc_table.v
rtl/bza_gc_select.v
rtl/bza_gc_out_stage.v
rtl/bza_gc_axi_rd.v
rtl/bza_gc_scan.v
rtl/bza_gc_move.v
rtl/bza_gc_erase_slot.v
rtl/bza_gc_erase_seq.v
rtl/bza_gc_erase_head.v
rtl/bza_gc_erase_free.v
rtl/bza_gc_erase.v
rtl/bza_gc_flash.v
rtl/bza_gc_csr_power.v
rtl/bza_gc_csr_counters.v
rtl/bza_gc_csr_errlog.v
rtl/bza_gc_csr_table.v
rtl/bza_gc_csr.v
rtl/bza_gc_top.v
