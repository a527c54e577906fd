# CLOCKS
# Times are in ps and loads in fF, the units of the ASAP7 standard-cell Liberty files.
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets count from the clock at the neighbouring registers, which sit on
# a tree as deep as ours, so the port delays go on a virtual clock of the same
# period. The layout must align its latency with our tree after CTS.
create_clock -name clk_port -period $clock_period

# Jitter only. Skew comes from the estimated tree before layout and from the
# propagated tree after it.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_port}]
set_clock_uncertainty -hold 10 [get_clocks {clk clk_port}]

# PORT GROUPS
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set data_outputs [all_outputs]

# INPUT DELAYS
# The sender is a register in the mesh stop, AXI fabric or APB bridge. The
# maximum is its clock-to-output at the slow corner plus a routed wire from the
# neighbouring block, about a fifth of the period.
# The minimum is the clock-to-output of that register at the fast corner with
# no wire, so hold is checked against the earliest change the sender can make.
set_input_delay -max 500 -clock clk_port $data_inputs
set_input_delay -min 20 -clock clk_port $data_inputs

# OUTPUT DELAYS
# The receiver captures in a register. The maximum covers its setup time and
# the wire to it, again a fifth of the period.
# The minimum is minus the receiver's hold time, so an output must stay stable
# for 20 ps after the edge.
set_output_delay -max 500 -clock clk_port $data_outputs
set_output_delay -min -20 -clock clk_port $data_outputs

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 $data_outputs

# FANOUT LIMIT
# The write mask of one directory way reaches 544 register-file pins. Without a
# fanout limit the resizer leaves such nets with slews of several ns.
set_max_fanout 32 [current_design]
