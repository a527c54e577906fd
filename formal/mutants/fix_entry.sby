[tasks]
m21
m29
m29_strict m29

[options]
mode prove

[engines]
abc pdr

[script]
m21: read_slang -D MUTANT=mkh_trk_entry_m21 -I rtl --top fix_entry_miter \
m29: read_slang -D MUTANT=mkh_trk_entry_m29 -I rtl --top fix_entry_miter \
m29_strict: -D STRICT_TOP_AGENT \
  rtl/mkh_amo_flow.v rtl/mkh_trk_stash.v rtl/mkh_trk_entry.v mkh_trk_entry_m21.v mkh_trk_entry_m29.v \
  fix_entry_miter.sv
prep -top fix_entry_miter

[files]
rtl/mkh_defs.vh rtl/mkh_defs.vh
rtl/mkh_amo_flow.v rtl/mkh_amo_flow.v
rtl/mkh_trk_stash.v rtl/mkh_trk_stash.v
rtl/mkh_trk_entry.v rtl/mkh_trk_entry.v
build/mutproof/src/mkh_trk_entry_m21.v
build/mutproof/src/mkh_trk_entry_m29.v
formal/mutants/fix_entry_miter.sv
