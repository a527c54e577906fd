[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top oarb_payload_miter rtl/mkh_rr_arb_below.v rtl/mkh_trk_oarb.v \
  formal/mutants/oarb_payload_miter.sv
prep -top oarb_payload_miter

[files]
rtl/mkh_rr_arb_below.v rtl/mkh_rr_arb_below.v
rtl/mkh_trk_oarb.v rtl/mkh_trk_oarb.v
formal/mutants/oarb_payload_miter.sv formal/mutants/oarb_payload_miter.sv
