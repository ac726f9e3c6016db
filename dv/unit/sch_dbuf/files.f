+incdir+rtl/include
rtl/lib/sch_ram_1r1w.v
rtl/hn/sch_dbuf.v
dv/checkers/sch_dbuf_chk.sv
dv/unit/sch_dbuf/tb_sch_dbuf.sv
