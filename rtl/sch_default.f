+incdir+rtl/include
rtl/lib/sch_fifo.v
rtl/lib/sch_lowest_set.v
rtl/lib/sch_ram_1r1w.v
rtl/lib/sch_ram_sp.v
rtl/lib/sch_rr_arb.v
rtl/lib/sch_rst_sync.v
rtl/lib/sch_secded_dec.v
rtl/lib/sch_secded_enc.v
rtl/hn/sch_amo.v
rtl/hn/sch_dbuf.v
rtl/hn/sch_egress.v
rtl/hn/sch_ingress.v
rtl/hn/sch_ingress_answer.v
rtl/hn/sch_ingress_dat.v
rtl/hn/sch_ingress_req.v
rtl/hn/sch_ingress_retry.v
rtl/hn/sch_mem.v
rtl/hn/sch_mem_queue.v
rtl/hn/sch_mem_rd.v
rtl/hn/sch_mem_wr.v
rtl/hn/sch_min.v
rtl/hn/sch_min_engine.v
rtl/hn/sch_min_row.v
rtl/hn/sch_min_pool.v
rtl/hn/sch_min_read.v
rtl/hn/sch_min_shadow.v
rtl/hn/sch_mout.v
rtl/hn/sch_pipe.v
rtl/hn/sch_pipe_decide.v
rtl/hn/sch_pipe_dispatch.v
rtl/hn/sch_pipe_look.v
rtl/hn/sch_pipe_park.v
rtl/hn/sch_pipe_pick.v
rtl/hn/sch_pipe_rec.v
rtl/hn/sch_pipe_recall.v
rtl/hn/sch_ras.v
rtl/hn/sch_sf.v
rtl/hn/sch_sf_dec.v
rtl/hn/sch_sf_enc.v
rtl/hn/sch_sf_evict.v
rtl/hn/sch_sf_update.v
rtl/hn/sch_sf_victim.v
rtl/hn/sch_snp.v
rtl/hn/sch_trk.v
rtl/hn/sch_trk_amo.v
rtl/hn/sch_trk_arb.v
rtl/hn/sch_trk_credit.v
rtl/hn/sch_trk_egr.v
rtl/hn/sch_trk_err.v
rtl/hn/sch_trk_mem.v
rtl/hn/sch_trk_vwr.v
rtl/hn/sch_trk_entry.v
rtl/hn/sch_top.v
