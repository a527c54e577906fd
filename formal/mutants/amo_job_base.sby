[tasks]
job
slots

[options]
mode prove

[engines]
abc pdr

[script]
job: read_slang -I rtl --top amo_job_base rtl/mkh_find_first.v rtl/mkh_find_first_tree.v rtl/mkh_fifo.v rtl/mkh_rr_arb_below.v rtl/mkh_amo_job.v amo_job_base.sv
job: prep -top amo_job_base
job: flatten
job: select -assert-count 1 w:u.fill_allowed
job: cutpoint w:u.fill_allowed
job: techmap
job: opt -fast
job: setundef -anyseq
slots: read_slang -I rtl --top amo_slots_hit rtl/mkh_amo_slots.v amo_slots_hit.sv
slots: prep -top amo_slots_hit

[files]
rtl/mkh_defs.vh rtl/mkh_defs.vh
rtl/mkh_find_first.v rtl/mkh_find_first.v
rtl/mkh_find_first_tree.v rtl/mkh_find_first_tree.v
rtl/mkh_fifo.v rtl/mkh_fifo.v
rtl/mkh_rr_arb_below.v rtl/mkh_rr_arb_below.v
rtl/mkh_amo_job.v rtl/mkh_amo_job.v
rtl/mkh_amo_slots.v rtl/mkh_amo_slots.v
formal/mutants/amo_job_base.sv
formal/mutants/amo_slots_hit.sv
