[tasks]
bmc
cover covers
cover_victim covers
cover_held covers
cover_race covers
cover_coarse covers
induct inducts
pdr
induct_one inducts one
cover_one covers one

[options]
bmc: mode bmc
bmc: depth 20
covers: mode cover
cover: depth 18
cover_victim: skip 19
cover_victim: depth 20
cover_held: skip 20
cover_held: depth 21
cover_race: skip 19
cover_race: depth 20
cover_coarse: depth 20
cover_one: depth 21
inducts: mode prove
inducts: depth 2
pdr: mode prove

[engines]
bmc: abc bmc3
covers: smtbmc yices
inducts: smtbmc bitwuzla
pdr: abc pdr

[script]
bmc: read_slang -D FORMAL -I rtl --top mkh_dir_fv \
cover: read_slang -D FORMAL -D COVER_GROUP -D COVER_ENTRY -I rtl --top mkh_dir_fv \
cover_victim: read_slang -D FORMAL -D COVER_GROUP -D COVER_VICTIM -I rtl --top mkh_dir_fv \
cover_held: read_slang -D FORMAL -D COVER_GROUP -D COVER_HELD -I rtl --top mkh_dir_fv \
cover_race: read_slang -D FORMAL -D COVER_GROUP -D COVER_RACE -I rtl --top mkh_dir_fv \
cover_coarse: read_slang -D FORMAL -D COVER_GROUP -D COVER_COARSE -I rtl --top mkh_dir_fv \
cover_one: read_slang -D FORMAL -D COVER_GROUP -D COVER_ONE -G NUM_PTRS=1 -I rtl --top mkh_dir_fv \
induct: read_slang -D FORMAL -D LEMMAS -I rtl --top mkh_dir_fv \
induct_one: read_slang -D FORMAL -D LEMMAS -G NUM_PTRS=1 -I rtl --top mkh_dir_fv \
pdr: read_slang -D FORMAL -D LEMMAS -I rtl --top mkh_dir_fv \
  rtl/mkh_ram_1r1w.v rtl/mkh_secded_enc.v rtl/mkh_secded_syn.v rtl/mkh_secded_cor.v \
  rtl/mkh_plru.v rtl/mkh_sharer_enc.v rtl/mkh_dir_match.v rtl/mkh_dir_resolve.v \
  rtl/mkh_dir_commit.v rtl/mkh_dir.v formal/mkh_dir_fv.sv
prep -top mkh_dir_fv
bmc: memory_map -formal
bmc: techmap
bmc: opt -fast
bmc: setundef -anyseq
inducts: flatten
inducts: memory_map
inducts: opt -fast
pdr: memory_map -formal
pdr: techmap
pdr: opt -fast
pdr: setundef -anyseq

[files]
rtl/mkh_defs.vh rtl/mkh_defs.vh
rtl/mkh_ram_1r1w.v rtl/mkh_ram_1r1w.v
rtl/mkh_secded_enc.v rtl/mkh_secded_enc.v
rtl/mkh_secded_syn.v rtl/mkh_secded_syn.v
rtl/mkh_secded_cor.v rtl/mkh_secded_cor.v
rtl/mkh_plru.v rtl/mkh_plru.v
rtl/mkh_sharer_enc.v rtl/mkh_sharer_enc.v
rtl/mkh_dir_match.v rtl/mkh_dir_match.v
rtl/mkh_dir_resolve.v rtl/mkh_dir_resolve.v
rtl/mkh_dir_commit.v rtl/mkh_dir_commit.v
rtl/mkh_dir.v rtl/mkh_dir.v
formal/mkh_dir_fv.sv formal/mkh_dir_fv.sv
