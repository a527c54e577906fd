[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang -I rtl --top enc_slot rtl/mkh_sharer_enc.v enc_slot.sv
prep -top enc_slot

[files]
rtl/mkh_defs.vh rtl/mkh_defs.vh
rtl/mkh_sharer_enc.v rtl/mkh_sharer_enc.v
formal/mutants/enc_slot.sv
