[tasks]
min
default
max

[options]
mode prove

[engines]
abc pdr

[script]
min: read_slang --top cd_idle_miter -G N=16 -G W=16 \
default: read_slang --top cd_idle_miter -G N=64 -G W=19 \
max: read_slang --top cd_idle_miter -G N=128 -G W=21 \
  rtl/mkh_rr_arb_below.v rtl/mkh_trk_oarb.v cd_idle_miter.sv
prep -top cd_idle_miter

[files]
rtl/mkh_rr_arb_below.v rtl/mkh_rr_arb_below.v
rtl/mkh_trk_oarb.v rtl/mkh_trk_oarb.v
formal/mutants/cd_idle_miter.sv
