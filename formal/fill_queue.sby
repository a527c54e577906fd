[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -I rtl --top mkh_fill_queue_fv \
  rtl/mkh_find_first_tree.v rtl/mkh_find_first.v rtl/mkh_fifo.v rtl/mkh_rr_arb_below.v rtl/mkh_amo_job.v \
  formal/mkh_fill_queue_fv.sv
prep -top mkh_fill_queue_fv
memory_map -formal
prove: techmap
prove: opt -fast
prove: setundef -anyseq
bmc: techmap
bmc: opt -fast
bmc: setundef -anyseq

[files]
rtl/mkh_defs.vh rtl/mkh_defs.vh
rtl/mkh_find_first_tree.v rtl/mkh_find_first_tree.v
rtl/mkh_find_first.v rtl/mkh_find_first.v
rtl/mkh_fifo.v rtl/mkh_fifo.v
rtl/mkh_rr_arb_below.v rtl/mkh_rr_arb_below.v
rtl/mkh_amo_job.v rtl/mkh_amo_job.v
formal/mkh_fill_queue_fv.sv formal/mkh_fill_queue_fv.sv
