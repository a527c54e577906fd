+incdir+rtl
+incdir+dv/tb
+define+GATE_LEVEL
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_32x46.v
dv/tb/tb_axi_mem.sv
dv/tb/tb_home.sv
