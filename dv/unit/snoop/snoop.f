+incdir+rtl
rtl/mkh_ram_1r1w.v
dv/macros/fakeregfile_32x46.v
dv/macros/fakeregfile_64x64.v
rtl/mkh_rr_arb_below.v
rtl/mkh_rr_arb.v
rtl/mkh_find_first_tree.v
rtl/mkh_find_first.v
rtl/mkh_snoop_eng.v
dv/sva/mkh_ram_1r1w_sva.sv
dv/sva/mkh_snoop_eng_sva.sv
dv/unit/snoop/tb_snoop.sv
