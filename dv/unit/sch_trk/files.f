+incdir+rtl/include
rtl/lib/sch_fifo.v
rtl/lib/sch_rr_arb.v
rtl/lib/sch_ram_1r1w.v
rtl/hn/sch_trk_arb.v
rtl/hn/sch_trk_credit.v
rtl/hn/sch_trk_egr.v
rtl/hn/sch_trk_err.v
rtl/hn/sch_trk_mem.v
rtl/hn/sch_trk_vwr.v
rtl/hn/sch_trk_entry.v
rtl/hn/sch_trk.v
rtl/hn/sch_trk_amo.v
rtl/hn/sch_amo.v
rtl/hn/sch_snp.v
rtl/hn/sch_sf_evict.v
dv/checkers/sch_trk_entry_chk.sv
dv/checkers/sch_trk_chk.sv
dv/checkers/sch_trk_amo_chk.sv
dv/checkers/sch_amo_chk.sv
dv/checkers/sch_snp_chk.sv
dv/checkers/sch_sf_evict_chk.sv
dv/unit/sch_trk/tb_sch_trk.sv
