+incdir+rtl/include
rtl/lib/sch_fifo.v
rtl/lib/sch_rr_arb.v
rtl/lib/sch_ram_1r1w.v
rtl/hn/sch_ingress_answer.v
rtl/hn/sch_ingress_dat.v
rtl/hn/sch_ingress_req.v
rtl/hn/sch_ingress_retry.v
rtl/hn/sch_ingress.v
dv/checkers/sch_ingress_chk.sv
dv/checkers/sch_rr_arb_chk.sv
dv/unit/sch_ingress/tb_sch_ingress.sv
