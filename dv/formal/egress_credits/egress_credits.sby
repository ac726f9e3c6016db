[tasks]
depth8
depth63

[options]
mode prove

[engines]
abc pdr

[script]
depth8: read_slang --top egress_credits -G DEPTH=8 sch_egress.v sch_rr_arb.v egress_credits.sv
depth63: read_slang --top egress_credits -G DEPTH=63 sch_egress.v sch_rr_arb.v egress_credits.sv
prep -top egress_credits
async2sync

[files]
../../../rtl/hn/sch_egress.v
../../../rtl/lib/sch_rr_arb.v
../../../rtl/include/sch_params.vh
../../../rtl/include/sch_msg.vh
egress_credits.sv
