# Timing constraints of sag_ptp_top, times in ps

set core_period 1875
set mac_period 8000
set input_max 600
set input_min 50
set output_max 600
set output_min 50
set mac_input_max 3000
set mac_input_min 50
set crossing_max 200
set crossing_min 0

create_clock -name core_clock -period $core_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Every receive and every transmit MAC clock runs at 125 MHz from its own
# oscillator. One clock per direction stands for all ports, because no path
# runs between two ports' MAC domains.
create_clock -name rx_clock -period $mac_period [get_ports {i_rx_clk[*]}]
create_clock -name tx_clock -period $mac_period [get_ports {i_tx_clk[*]}]
set_clock_uncertainty 100 [get_clocks {rx_clock tx_clock}]

# Cut the paths from the core to the MAC domains and between them
set mac_clocks [get_clocks {rx_clock tx_clock}]
set_false_path -from [get_clocks core_clock] -to $mac_clocks
set_false_path -from [get_clocks rx_clock] -to [get_clocks tx_clock]
set_false_path -from [get_clocks tx_clock] -to [get_clocks rx_clock]

# The MAC domains reach the core only through the Gray event count and the
# reset flag of each source, each bit into the first flop of a synchronizer.
# Their delay adds to the timestamp, and their skew must stay far below the
# cycle by which the count trails the flag, so each bit is held between 0 and
# 200 ps from its MAC flop's clock pin, which bounds the skew across the five
# bits of a source to 200 ps. Clock groups would override these limits, so the
# other directions are cut by false paths instead, and clock latency is left
# to the clock trees. The core has no layout, so no layout constraint file
# carries this bound.
set_max_delay $crossing_max -ignore_clock_latency -from $mac_clocks -to [get_clocks core_clock]
set_min_delay $crossing_min -ignore_clock_latency -from $mac_clocks -to [get_clocks core_clock]

# SFD pulses and MAC resets come from the MAC flops of their own domain
set rx_inputs [get_ports {i_rx_sfd[*] i_rx_rst_n[*]}]
set tx_inputs [get_ports {i_tx_sfd[*] i_tx_rst_n[*]}]
set_input_delay -max $mac_input_max -clock rx_clock $rx_inputs
set_input_delay -min $mac_input_min -clock rx_clock $rx_inputs
set_input_delay -max $mac_input_max -clock tx_clock $tx_inputs
set_input_delay -min $mac_input_min -clock tx_clock $tx_inputs

# Everything else is in the core domain
set clock_ports [get_ports {i_clk i_rx_clk[*] i_tx_clk[*]}]
set core_inputs [delete_from_list [all_inputs] $clock_ports]
set core_inputs [delete_from_list $core_inputs $rx_inputs]
set core_inputs [delete_from_list $core_inputs $tx_inputs]
set_input_delay -max $input_max -clock core_clock $core_inputs
set_input_delay -min $input_min -clock core_clock $core_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]
