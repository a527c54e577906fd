[tasks]
direct
staged
wide

[options]
mode prove

[engines]
abc pdr

[script]
direct: read_slang --top oarb_one_class_miter -G N=16 -G PICK_STAGE=0 \
staged: read_slang --top oarb_one_class_miter -G N=16 -G PICK_STAGE=1 \
wide: read_slang --top oarb_one_class_miter -G N=64 -G PICK_STAGE=1 \
  rtl/mkh_rr_arb_below.v rtl/mkh_trk_oarb.v mkh_trk_oarb_m71.v oarb_one_class_miter.sv
prep -top oarb_one_class_miter

[files]
rtl/mkh_rr_arb_below.v rtl/mkh_rr_arb_below.v
rtl/mkh_trk_oarb.v rtl/mkh_trk_oarb.v
build/mutproof/src/mkh_trk_oarb_m71.v
formal/mutants/oarb_one_class_miter.sv
