[tasks]
prove proofs four
cover covers four
prove_one proofs one
cover_one covers one
prove_odd proofs odd
cover_odd covers odd

[options]
proofs: mode prove
covers: mode cover
covers: depth 12

[engines]
proofs: abc pdr
covers: smtbmc yices

[script]
four: read_slang -D FORMAL -I rtl --top mkh_sharer_enc_fv rtl/mkh_sharer_enc.v formal/mkh_sharer_enc_fv.sv
one: read_slang -D FORMAL -I rtl -G NUM_PTRS=1 --top mkh_sharer_enc_fv rtl/mkh_sharer_enc.v formal/mkh_sharer_enc_fv.sv
odd: read_slang -D FORMAL -I rtl -G NUM_CA=5 --top mkh_sharer_enc_fv rtl/mkh_sharer_enc.v formal/mkh_sharer_enc_fv.sv
prep -top mkh_sharer_enc_fv

[files]
rtl/mkh_defs.vh rtl/mkh_defs.vh
rtl/mkh_sharer_enc.v rtl/mkh_sharer_enc.v
formal/mkh_sharer_enc_fv.sv formal/mkh_sharer_enc_fv.sv
