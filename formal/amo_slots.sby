[tasks]
pair
prove
cover

[options]
pair: mode prove
pair: depth 1
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
pair: read_slang -D FORMAL -D PAIR -I rtl --top mkh_amo_slots_fv rtl/mkh_amo_slots.v dv/sva/mkh_amo_slots_model.sv formal/mkh_amo_slots_fv.sv
prove: read_slang -D FORMAL -D LEMMAS -I rtl --top mkh_amo_slots_fv rtl/mkh_amo_slots.v dv/sva/mkh_amo_slots_model.sv formal/mkh_amo_slots_fv.sv
cover: read_slang -D FORMAL -I rtl --top mkh_amo_slots_fv rtl/mkh_amo_slots.v dv/sva/mkh_amo_slots_model.sv formal/mkh_amo_slots_fv.sv
prep -top mkh_amo_slots_fv
memory_map -formal
opt -fast

[files]
rtl/mkh_defs.vh rtl/mkh_defs.vh
rtl/mkh_amo_slots.v rtl/mkh_amo_slots.v
dv/sva/mkh_amo_slots_model.sv dv/sva/mkh_amo_slots_model.sv
formal/mkh_amo_slots_fv.sv formal/mkh_amo_slots_fv.sv
