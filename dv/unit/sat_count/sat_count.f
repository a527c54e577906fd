rtl/mkh_sat_count.v
dv/sva/mkh_sat_count_sva.sv
dv/unit/sat_count/tb_sat_count.sv
