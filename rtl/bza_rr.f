+incdir+rtl/include
rtl/bza_ram_1r1w.v
rtl/bza_ram_1rw.v
rtl/bza_fifo.v
rtl/bza_reg_slice.v
rtl/bza_rr_job.v
rtl/bza_rr_hist.v
rtl/bza_rr_seq.v
rtl/bza_rr_sense.v
rtl/bza_rr_load.v
rtl/bza_rr_ldpc.v
rtl/bza_rr_out.v
rtl/bza_rr_csr.v
rtl/bza_rr_top.v
