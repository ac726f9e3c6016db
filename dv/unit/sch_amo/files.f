+incdir+rtl/include
rtl/lib/sch_ram_1r1w.v
rtl/lib/sch_fifo.v
rtl/hn/sch_dbuf.v
rtl/hn/sch_amo.v
dv/checkers/sch_dbuf_chk.sv
dv/checkers/sch_amo_chk.sv
dv/unit/sch_amo/tb_sch_amo.sv
