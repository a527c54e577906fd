[tasks]
ptr_slot prove
ptr_slot_bmc ptr_slot bmc
ptr_slot_cover ptr_slot cover
remove_result prove

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 22
cover: mode cover
cover: depth 22

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
ptr_slot: read_slang -D PTR_SLOT -I rtl --top dir_env \
remove_result: read_slang -D REMOVE_RESULT -I rtl --top dir_env \
  rtl/mkh_ram_1r1w.v rtl/mkh_secded_enc.v rtl/mkh_secded_syn.v rtl/mkh_secded_cor.v \
  rtl/mkh_plru.v rtl/mkh_sharer_enc.v rtl/mkh_dir_match.v rtl/mkh_dir_resolve.v \
  rtl/mkh_dir_commit.v rtl/mkh_dir.v formal/mutants/dir_env.sv
prep -top dir_env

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
formal/mutants/dir_env.sv formal/mutants/dir_env.sv
