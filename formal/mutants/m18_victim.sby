[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl --top m18_victim_miter \
  rtl/mkh_rr_arb_below.v rtl/mkh_trk_oarb.v rtl/mkh_victim_eng.v \
  mkh_victim_eng_m18.v m18_victim_miter.sv
prep -top m18_victim_miter

[files]
rtl/mkh_defs.vh rtl/mkh_defs.vh
rtl/mkh_rr_arb_below.v rtl/mkh_rr_arb_below.v
rtl/mkh_trk_oarb.v rtl/mkh_trk_oarb.v
rtl/mkh_victim_eng.v rtl/mkh_victim_eng.v
build/mutproof/src/mkh_victim_eng_m18.v
formal/mutants/m18_victim_miter.sv
