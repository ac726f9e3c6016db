[tasks]
depth4
depth8

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang --top mem_queue_order -G DEPTH=4 sch_mem_queue.v mem_queue_order.sv
depth8: read_slang --top mem_queue_order -G DEPTH=8 sch_mem_queue.v mem_queue_order.sv
prep -top mem_queue_order
async2sync

[files]
../../../rtl/hn/sch_mem_queue.v
mem_queue_order.sv
