[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top dbuf_lines sch_dbuf.v sch_ram_1r1w.v dbuf_lines.sv
prep -top dbuf_lines
async2sync

[files]
../../../rtl/hn/sch_dbuf.v
../../../rtl/lib/sch_ram_1r1w.v
../include/sch_params.vh
dbuf_lines.sv
