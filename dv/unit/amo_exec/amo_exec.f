+incdir+rtl
rtl/mkh_ram_1r1w.v
dv/macros/fakeregfile_32x46.v
dv/macros/fakeregfile_64x64.v
rtl/mkh_amo_alu.v
rtl/mkh_amo_exec.v
dv/sva/mkh_ram_1r1w_sva.sv
dv/sva/mkh_amo_exec_sva.sv
dv/unit/amo_exec/tb_amo_exec.sv
