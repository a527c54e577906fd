[tasks]
home
data
home_cover
data_cover

[options]
home: mode prove
data: mode prove
home_cover: mode cover
home_cover: depth 8
data_cover: mode cover
data_cover: depth 8

[engines]
home: abc pdr
data: abc pdr
home_cover: smtbmc yices
data_cover: smtbmc yices

[script]
home: read_slang -I rtl --top amo_home_return dv/macros/fakeregfile_32x46.v dv/macros/fakeregfile_64x64.v rtl/mkh_ram_1r1w.v rtl/mkh_amo_alu.v rtl/mkh_amo_exec.v amo_read_return.sv
home_cover: read_slang -I rtl --top amo_home_return dv/macros/fakeregfile_32x46.v dv/macros/fakeregfile_64x64.v rtl/mkh_ram_1r1w.v rtl/mkh_amo_alu.v rtl/mkh_amo_exec.v amo_read_return.sv
home: prep -top amo_home_return
home_cover: prep -top amo_home_return
data: read_slang -I rtl --top amo_data_return dv/macros/fakeregfile_32x46.v dv/macros/fakeregfile_64x64.v rtl/mkh_ram_1r1w.v rtl/mkh_fifo.v rtl/mkh_rr_arb_below.v rtl/mkh_rr_arb.v rtl/mkh_dbuf.v amo_read_return.sv
data_cover: read_slang -I rtl --top amo_data_return dv/macros/fakeregfile_32x46.v dv/macros/fakeregfile_64x64.v rtl/mkh_ram_1r1w.v rtl/mkh_fifo.v rtl/mkh_rr_arb_below.v rtl/mkh_rr_arb.v rtl/mkh_dbuf.v amo_read_return.sv
data: prep -top amo_data_return
data_cover: prep -top amo_data_return

[files]
dv/macros/fakeregfile_32x46.v dv/macros/fakeregfile_32x46.v
dv/macros/fakeregfile_64x64.v dv/macros/fakeregfile_64x64.v
rtl/mkh_defs.vh rtl/mkh_defs.vh
rtl/mkh_ram_1r1w.v rtl/mkh_ram_1r1w.v
rtl/mkh_amo_alu.v rtl/mkh_amo_alu.v
rtl/mkh_amo_exec.v rtl/mkh_amo_exec.v
rtl/mkh_fifo.v rtl/mkh_fifo.v
rtl/mkh_rr_arb_below.v rtl/mkh_rr_arb_below.v
rtl/mkh_rr_arb.v rtl/mkh_rr_arb.v
rtl/mkh_dbuf.v rtl/mkh_dbuf.v
formal/mutants/amo_read_return.sv
