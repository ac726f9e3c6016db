+incdir+rtl/include
rtl/lib/sch_fifo.v
rtl/hn/sch_ras.v
dv/checkers/sch_ras_chk.sv
dv/unit/sch_ras/tb_sch_ras.sv
