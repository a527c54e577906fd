[tasks]
small
default
max

[options]
mode prove

[engines]
smtbmc yices

[script]
small: read_slang -I rtl --top enc_slot rtl/mkh_sharer_enc.v enc_slot.sv
default: read_slang -I rtl --top enc_slot -G NUM_CA=64 -G NUM_IO=16 -G NUM_PTRS=4 -G NUM_TRK=64 -G NUM_SETS=4096 -G NUM_WAYS=16 -G MAX_RD=48 rtl/mkh_sharer_enc.v enc_slot.sv
max: read_slang -I rtl --top enc_slot -G NUM_CA=256 -G NUM_IO=16 -G NUM_PTRS=8 -G NUM_TRK=128 -G NUM_SETS=4096 -G NUM_WAYS=16 -G MAX_RD=126 rtl/mkh_sharer_enc.v enc_slot.sv
prep -top enc_slot

[files]
rtl/mkh_defs.vh rtl/mkh_defs.vh
rtl/mkh_sharer_enc.v rtl/mkh_sharer_enc.v
formal/mutants/enc_slot.sv
