+incdir+rtl/include
rtl/lib/sch_ram_1r1w.v
rtl/lib/sch_fifo.v
rtl/lib/sch_rr_arb.v
rtl/hn/sch_dbuf.v
rtl/hn/sch_mem_queue.v
rtl/hn/sch_mem_rd.v
rtl/hn/sch_mem_wr.v
rtl/hn/sch_mem.v
dv/checkers/sch_dbuf_chk.sv
dv/checkers/sch_mem_chk.sv
dv/checkers/sch_rr_arb_chk.sv
dv/unit/sch_mem/tb_sch_mem.sv
