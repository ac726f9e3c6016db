+incdir+rtl/include
rtl/lib/sch_rr_arb.v
rtl/hn/sch_egress.v
dv/checkers/sch_egress_chk.sv
dv/checkers/sch_rr_arb_chk.sv
dv/unit/sch_egress/tb_sch_egress.sv
