[tasks]
bmc
induct
cover

[options]
bmc: mode bmc
bmc: depth 20
induct: mode prove
induct: depth 4
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
induct: smtbmc yices
cover: smtbmc yices

[script]
~induct: read_slang -D FORMAL -I rtl --top mkh_setq_fv \
induct: read_slang -D FORMAL -D LEMMAS -I rtl --top mkh_setq_fv \
  rtl/mkh_find_first_tree.v rtl/mkh_find_first.v rtl/mkh_rr_arb_below.v rtl/mkh_rr_arb.v \
  rtl/mkh_fifo.v rtl/mkh_trk_oarb.v rtl/mkh_amo_flow.v rtl/mkh_trk_stash.v rtl/mkh_victim_eng.v \
  rtl/mkh_trk_entry.v rtl/mkh_trk.v formal/mkh_setq_fv.sv
prep -top mkh_setq_fv
memory_map -formal
bmc: techmap
bmc: opt -fast
bmc: setundef -anyseq

[files]
rtl/mkh_defs.vh rtl/mkh_defs.vh
rtl/mkh_find_first_tree.v rtl/mkh_find_first_tree.v
rtl/mkh_find_first.v rtl/mkh_find_first.v
rtl/mkh_rr_arb_below.v rtl/mkh_rr_arb_below.v
rtl/mkh_rr_arb.v rtl/mkh_rr_arb.v
rtl/mkh_fifo.v rtl/mkh_fifo.v
rtl/mkh_trk_oarb.v rtl/mkh_trk_oarb.v
rtl/mkh_amo_flow.v rtl/mkh_amo_flow.v
rtl/mkh_trk_stash.v rtl/mkh_trk_stash.v
rtl/mkh_victim_eng.v rtl/mkh_victim_eng.v
rtl/mkh_trk_entry.v rtl/mkh_trk_entry.v
rtl/mkh_trk.v rtl/mkh_trk.v
formal/mkh_setq_fv.sv formal/mkh_setq_fv.sv
