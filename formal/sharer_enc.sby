[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -I rtl --top mkh_sharer_enc_fv rtl/mkh_sharer_enc.v formal/mkh_sharer_enc_fv.sv
prep -top mkh_sharer_enc_fv

[files]
rtl/mkh_defs.vh rtl/mkh_defs.vh
rtl/mkh_sharer_enc.v rtl/mkh_sharer_enc.v
formal/mkh_sharer_enc_fv.sv formal/mkh_sharer_enc_fv.sv
