[tasks]
n4
n8

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang --top rr_arb_bound -G N=4 sch_rr_arb.v rr_arb_bound.sv
n8: read_slang --top rr_arb_bound -G N=8 sch_rr_arb.v rr_arb_bound.sv
prep -top rr_arb_bound
async2sync

[files]
../../../rtl/lib/sch_rr_arb.v
rr_arb_bound.sv
