+incdir+rtl
rtl/mkh_ram_1r1w.v
dv/macros/fakeregfile_32x46.v
dv/macros/fakeregfile_64x64.v
rtl/mkh_secded_enc.v
rtl/mkh_secded_syn.v
rtl/mkh_secded_cor.v
rtl/mkh_plru.v
rtl/mkh_sharer_enc.v
rtl/mkh_dir_match.v
rtl/mkh_dir_resolve.v
rtl/mkh_dir_commit.v
rtl/mkh_dir.v
rtl/mkh_rr_arb_below.v
rtl/mkh_trk_oarb.v
rtl/mkh_victim_eng.v
dv/sva/mkh_dir_sva.sv
dv/sva/mkh_sharer_enc_sva.sv
dv/sva/mkh_victim_eng_sva.sv
dv/unit/dir/tb_dir.sv
