`verilator_config

// Line and branch coverage is measured on the RTL only.
coverage_off -file "dv/*"
