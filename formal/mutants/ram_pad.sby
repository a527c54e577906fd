[tasks]
dbuf_min
dir_min
dir_default
dir_max
dir_pnr
job_default
job_max

[options]
mode prove

[engines]
smtbmc yices

[script]
dbuf_min: read_slang --top ram_pad_miter -G DEPTH=32 -G WIDTH=256 \
dir_min: read_slang --top ram_pad_miter -G DEPTH=64 -G WIDTH=195 \
dir_default: read_slang --top ram_pad_miter -G DEPTH=4096 -G WIDTH=1039 \
dir_max: read_slang --top ram_pad_miter -G DEPTH=4096 -G WIDTH=1759 \
dir_pnr: read_slang --top ram_pad_miter -G DEPTH=512 -G WIDTH=1103 \
job_default: read_slang --top ram_pad_miter -G DEPTH=64 -G WIDTH=88 \
job_max: read_slang --top ram_pad_miter -G DEPTH=128 -G WIDTH=134 \
  regfile_blackbox.v mkh_ram_1r1w.v mkh_ram_1r1w_m83.v ram_pad_miter.sv
prep -top ram_pad_miter

[files]
rtl/mkh_ram_1r1w.v
build/mutproof/src/mkh_ram_1r1w_m83.v
formal/mutants/regfile_blackbox.v
formal/mutants/ram_pad_miter.sv
