`verilator_config

// Line and branch coverage is measured on the RTL only.
coverage_off -file "dv/*"

// The testbench's tasks that are not inlined read and write module variables,
// which Verilator reports as IMPURE. The count preload writes an RTL register
// from one of them at a falling edge, which it reports as BLKANDNBLK.
lint_off -rule IMPURE -file "dv/tb/*"
lint_off -rule BLKANDNBLK -file "rtl/mkh_sat_count.v"
