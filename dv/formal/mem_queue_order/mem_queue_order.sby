[tasks]
slots4
slots8

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
slots4: read_slang --top mem_queue_order -G SLOTS=4 sch_mem_queue.v mem_queue_order.sv
slots8: read_slang --top mem_queue_order -G SLOTS=8 sch_mem_queue.v mem_queue_order.sv
prep -top mem_queue_order
async2sync

[files]
../../../rtl/hn/sch_mem_queue.v
mem_queue_order.sv
