+incdir+rtl
rtl/mkh_fifo.v
rtl/mkh_rr_arb_below.v
rtl/mkh_rr_arb.v
rtl/mkh_ram_1r1w.v
rtl/mkh_secded_enc.v
rtl/mkh_secded_syn.v
rtl/mkh_secded_cor.v
rtl/mkh_plru.v
rtl/mkh_sharer_enc.v
rtl/mkh_mesh_port.v
rtl/mkh_find_first_tree.v
rtl/mkh_find_first.v
rtl/mkh_admit.v
rtl/mkh_amo_flow.v
rtl/mkh_trk_stash.v
rtl/mkh_trk_entry.v
rtl/mkh_trk_oarb.v
rtl/mkh_victim_eng.v
rtl/mkh_trk.v
rtl/mkh_dir_match.v
rtl/mkh_dir_resolve.v
rtl/mkh_dir_commit.v
rtl/mkh_dir.v
rtl/mkh_snoop_eng.v
rtl/mkh_dbuf.v
rtl/mkh_amo_slots.v
rtl/mkh_amo_job.v
rtl/mkh_amo_issue.v
rtl/mkh_amo_alu.v
rtl/mkh_amo_exec.v
rtl/mkh_amo.v
rtl/mkh_mem_port.v
rtl/mkh_sat_count.v
rtl/mkh_ras_seq.v
rtl/mkh_ras.v
rtl/mkh_home.v
