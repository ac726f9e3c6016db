+incdir+rtl/include
rtl/lib/sch_ram_sp.v
rtl/lib/sch_secded_enc.v
rtl/lib/sch_secded_dec.v
rtl/hn/sch_sf_enc.v
rtl/hn/sch_sf_dec.v
rtl/hn/sch_sf_victim.v
rtl/hn/sch_sf_update.v
rtl/hn/sch_sf.v
rtl/hn/sch_pipe_decide.v
rtl/hn/sch_pipe_dispatch.v
rtl/hn/sch_pipe_look.v
rtl/hn/sch_pipe_park.v
rtl/hn/sch_pipe_pick.v
rtl/hn/sch_pipe_rec.v
rtl/hn/sch_pipe_recall.v
rtl/hn/sch_pipe.v
dv/checkers/sch_sf_chk.sv
dv/checkers/sch_pipe_chk.sv
dv/unit/sch_pipe/tb_sch_pipe.sv
