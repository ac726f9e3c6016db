[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top sf_owner sch_pipe_decide.v sf_owner.sv
prep -top sf_owner

[files]
../../../rtl/hn/sch_pipe_decide.v
../../../rtl/include/sch_params.vh
../../../rtl/include/sch_msg.vh
../../../rtl/include/sch_dir.vh
sf_owner.sv
