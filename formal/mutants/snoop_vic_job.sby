[tasks]
min
default
read_fault
read_fault_default

[options]
mode prove
depth 2
read_fault: expect fail
read_fault: depth 8
read_fault_default: expect fail
read_fault_default: depth 8

[engines]
smtbmc --nomem bitwuzla

[script]
min: read_slang -D MUTANT=mkh_snoop_eng_m113 -I rtl --top snoop_vic_job_miter \
default: read_slang -D MUTANT=mkh_snoop_eng_m113 -D JOB_RAM_MACROS -I rtl --top snoop_vic_job_miter -G NUM_CA=64 -G NUM_IO=16 -G NUM_PTRS=4 -G NUM_TRK=64 -G NUM_SETS=4096 -G NUM_WAYS=16 -G MAX_RD=48 \
read_fault: read_slang -D MUTANT=mkh_snoop_eng_m113_read -I rtl --top snoop_vic_job_miter \
read_fault_default: read_slang -D MUTANT=mkh_snoop_eng_m113_read -D JOB_RAM_MACROS -I rtl --top snoop_vic_job_miter -G NUM_CA=64 -G NUM_IO=16 -G NUM_PTRS=4 -G NUM_TRK=64 -G NUM_SETS=4096 -G NUM_WAYS=16 -G MAX_RD=48 \
  fakeregfile_64x64.v mkh_ram_1r1w.v mkh_rr_arb_below.v mkh_rr_arb.v mkh_find_first_tree.v \
  mkh_find_first.v mkh_snoop_eng.v \
  mkh_snoop_eng_m113.v mkh_snoop_eng_m113_read.v snoop_vic_job_miter.sv
prep -top snoop_vic_job_miter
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
build/mutproof/src/mkh_snoop_eng_m113.v
build/mutproof/src/mkh_snoop_eng_m113_read.v
formal/mutants/snoop_vic_job_miter.sv
