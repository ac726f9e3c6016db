rtl/lib/sch_lowest_set.v
dv/unit/sch_lowest_set/tb_sch_lowest_set.sv
