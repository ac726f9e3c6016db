+incdir+rtl/include
rtl/lib/sch_ram_1r1w.v
rtl/lib/sch_ram_sp.v
rtl/lib/sch_fifo.v
rtl/lib/sch_lowest_set.v
rtl/lib/sch_rr_arb.v
rtl/lib/sch_secded_enc.v
rtl/lib/sch_secded_dec.v
rtl/hn/sch_mem_queue.v
rtl/hn/sch_mem_rd.v
rtl/hn/sch_mem_wr.v
rtl/hn/sch_mem.v
rtl/hn/sch_min_shadow.v
rtl/hn/sch_min_pool.v
rtl/hn/sch_min_read.v
rtl/hn/sch_min_row.v
rtl/hn/sch_min_engine.v
rtl/hn/sch_min.v
dv/checkers/sch_mem_chk.sv
dv/checkers/sch_min_chk.sv
dv/unit/sch_min/tb_sch_min.sv
