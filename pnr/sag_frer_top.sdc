# Layout constraints of sag_frer_top, times in ps

set clk_period 1876
set setup_uncertainty 50
set hold_uncertainty 20
set input_max 600
set input_min 50
set output_max 600
set output_min 50

create_clock -name core_clock -period $clk_period [get_ports i_clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks core_clock]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks core_clock]

# The port delays are the budgets of synthesis, counted from the clock edge.
# Once the tree is built, port_reference.tcl counts them from the clock's
# arrival at the register of median latency, at each corner, because a
# neighbour clocked by the same tree launches and captures at that time.
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $input_max -clock core_clock $inputs
set_input_delay -min $input_min -clock core_clock $inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# The reset fans out to every register unbuffered until placement repairs it,
# so its paths are left out here and time_reset.tcl times them from then on.
set_false_path -from [get_ports i_rst_n]
