+incdir+rtl
rtl/mkh_ram_1r1w.v
rtl/mkh_secded_enc.v
rtl/mkh_secded_syn.v
rtl/mkh_secded_cor.v
rtl/mkh_plru.v
rtl/mkh_sharer_enc.v
rtl/mkh_dir_match.v
rtl/mkh_dir_resolve.v
rtl/mkh_dir_commit.v
rtl/mkh_dir.v
formal/mkh_sharer_enc_fv.sv
formal/mkh_sharer_enc_fv_sva.sv
formal/mkh_dir_fv.sv
formal/mkh_dir_fv_sva.sv
formal/tb_formal.sv
