# Timing constraints of sag_frer_top, times in ps

set clock_period 1876
set input_max 600
set input_min 50
set output_max 600
set output_min 50

create_clock -name core_clock -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]
