[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top park_order sch_pipe_park.v sch_lowest_set.v park_order.sv
prep -top park_order
async2sync

[files]
../../../rtl/hn/sch_pipe_park.v
../../../rtl/lib/sch_lowest_set.v
../include/sch_params.vh
park_order.sv
