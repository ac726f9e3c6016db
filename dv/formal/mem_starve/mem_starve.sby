[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top mem_starve sch_mem_rd.v sch_mem_queue.v sch_rr_arb.v mem_starve.sv
prep -top mem_starve
async2sync

[files]
../../../rtl/hn/sch_mem_rd.v
../../../rtl/hn/sch_mem_queue.v
../../../rtl/lib/sch_rr_arb.v
../include/sch_params.vh
../../../rtl/include/sch_dir.vh
../../../rtl/include/sch_regs.vh
../../../rtl/include/sch_hash.vh
mem_starve.sv
