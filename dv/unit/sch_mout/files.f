+incdir+rtl/include
rtl/hn/sch_mout.v
dv/checkers/sch_mout_chk.sv
dv/unit/sch_mout/tb_sch_mout.sv
