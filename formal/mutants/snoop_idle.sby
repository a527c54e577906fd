[tasks]
m132
m132_default
m133
m133_default
count_fault

[options]
mode prove
depth 2
count_fault: expect fail
count_fault: depth 8

[engines]
smtbmc --nomem bitwuzla

[script]
m132: read_slang -D MUTANT=mkh_snoop_eng_m132 -I rtl --top snoop_idle_miter \
m132_default: read_slang -D MUTANT=mkh_snoop_eng_m132 -D JOB_RAM_MACROS -I rtl --top snoop_idle_miter -G NUM_CA=64 -G NUM_IO=16 -G NUM_PTRS=4 -G NUM_TRK=64 -G NUM_SETS=4096 -G NUM_WAYS=16 -G MAX_RD=48 \
m133: read_slang -D MUTANT=mkh_snoop_eng_m133 -I rtl --top snoop_idle_miter \
m133_default: read_slang -D MUTANT=mkh_snoop_eng_m133 -D JOB_RAM_MACROS -I rtl --top snoop_idle_miter -G NUM_CA=64 -G NUM_IO=16 -G NUM_PTRS=4 -G NUM_TRK=64 -G NUM_SETS=4096 -G NUM_WAYS=16 -G MAX_RD=48 \
count_fault: read_slang -D MUTANT=mkh_snoop_eng_m129 -I rtl --top snoop_idle_miter \
  fakeregfile_64x64.v mkh_ram_1r1w.v mkh_rr_arb_below.v mkh_rr_arb.v mkh_find_first_tree.v \
  mkh_find_first.v mkh_snoop_eng.v \
  mkh_snoop_eng_m132.v mkh_snoop_eng_m133.v mkh_snoop_eng_m129.v snoop_idle_miter.sv
prep -top snoop_idle_miter
techmap t:$shiftx
setundef -anyseq

[files]
dv/macros/fakeregfile_64x64.v
rtl/mkh_defs.vh rtl/mkh_defs.vh
rtl/mkh_ram_1r1w.v
rtl/mkh_rr_arb_below.v
rtl/mkh_rr_arb.v
rtl/mkh_find_first_tree.v
rtl/mkh_find_first.v
rtl/mkh_snoop_eng.v
build/mutproof/src/mkh_snoop_eng_m132.v
build/mutproof/src/mkh_snoop_eng_m133.v
build/mutproof/src/mkh_snoop_eng_m129.v
formal/mutants/snoop_idle_miter.sv
