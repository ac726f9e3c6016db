+incdir+rtl/include
rtl/lib/sch_lowest_set.v
rtl/lib/sch_ram_sp.v
rtl/lib/sch_secded_enc.v
rtl/lib/sch_secded_dec.v
rtl/hn/sch_sf_enc.v
rtl/hn/sch_sf_dec.v
rtl/hn/sch_sf_victim.v
rtl/hn/sch_sf_update.v
rtl/hn/sch_sf.v
dv/checkers/sch_sf_chk.sv
dv/unit/sch_sf/sch_sf_bench.sv
dv/unit/sch_sf/tb_sch_sf.sv
