[tasks]
n2
n3
n4
n16

[options]
mode prove

[engines]
abc pdr

[script]
n2: read_slang --top arb_reset_miter -G N=2 \
n3: read_slang --top arb_reset_miter -G N=3 \
n4: read_slang --top arb_reset_miter -G N=4 \
n16: read_slang --top arb_reset_miter -G N=16 \
  mkh_rr_arb_below.v mkh_rr_arb.v mkh_rr_arb_m85.v arb_reset_miter.sv
prep -top arb_reset_miter

[files]
rtl/mkh_rr_arb_below.v
rtl/mkh_rr_arb.v
build/mutproof/src/mkh_rr_arb_m85.v
formal/mutants/arb_reset_miter.sv
