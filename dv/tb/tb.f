+incdir+rtl
+incdir+dv/tb
-f rtl/mkh_home.f
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_32x46.v
dv/tb/tb_axi_mem.sv
dv/tb/tb_home.sv
dv/tb/tb_rready_check.sv
dv/sva/mkh_admit_sva.sv
dv/sva/mkh_amo_exec_sva.sv
dv/sva/mkh_amo_flow_sva.sv
dv/sva/mkh_amo_issue_sva.sv
dv/sva/mkh_amo_job_sva.sv
dv/sva/mkh_amo_line_sva.sv
dv/sva/mkh_amo_slots_model.sv
dv/sva/mkh_amo_slots_sva.sv
dv/sva/mkh_amo_slots_refuse_sva.sv
dv/sva/mkh_amo_sva.sv
dv/sva/mkh_dbuf_sva.sv
dv/sva/mkh_dir_sva.sv
dv/sva/mkh_fifo_sva.sv
dv/sva/mkh_fill_queue_sva.sv
dv/sva/mkh_fill_queue_order_sva.sv
dv/sva/mkh_fill_ready_sva.sv
dv/sva/mkh_mem_port_sva.sv
dv/sva/mkh_mesh_port_sva.sv
dv/sva/mkh_rsp_turn_sva.sv
dv/sva/mkh_ram_1r1w_sva.sv
dv/sva/mkh_ras_sva.sv
dv/sva/mkh_sat_count_sva.sv
dv/sva/mkh_set_queue_sva.sv
dv/sva/mkh_sharer_enc_sva.sv
dv/sva/mkh_snoop_eng_sva.sv
dv/sva/mkh_trk_sva.sv
dv/sva/mkh_victim_eng_sva.sv
