[tasks]
m51

[options]
mode prove

[engines]
abc pdr

[script]
m51: read_slang -D MUTANT=mkh_amo_alu_m51 -I rtl --top alu_miter \
  rtl/mkh_amo_alu.v mkh_amo_alu_m51.v alu_miter.sv
prep -top alu_miter

[files]
rtl/mkh_defs.vh rtl/mkh_defs.vh
rtl/mkh_amo_alu.v rtl/mkh_amo_alu.v
build/mutproof/src/mkh_amo_alu_m51.v
formal/mutants/alu_miter.sv
