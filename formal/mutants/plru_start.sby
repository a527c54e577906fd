[tasks]
ways2
ways4
ways8
ways16

[options]
mode prove

[engines]
smtbmc yices

[script]
ways2: read_slang --top plru_start_miter -G NUM_WAYS=2 \
ways4: read_slang --top plru_start_miter -G NUM_WAYS=4 \
ways8: read_slang --top plru_start_miter -G NUM_WAYS=8 \
ways16: read_slang --top plru_start_miter -G NUM_WAYS=16 \
  mkh_plru.v mkh_plru_m81.v plru_start_miter.sv
prep -top plru_start_miter

[files]
rtl/mkh_plru.v
build/mutproof/src/mkh_plru_m81.v
formal/mutants/plru_start_miter.sv
