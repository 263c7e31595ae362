# Timing constraints of sag_ptp_top, times in ps

set core_period 1876
set mac_period 8000
set input_max 600
set input_min 50
set output_max 600
set output_min 50
set mac_input_max 3000
set mac_input_min 50

create_clock -name core_clock -period $core_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Every receive and every transmit MAC clock runs at 125 MHz from its own
# oscillator. One clock per direction stands for all ports, because no path
# runs between two ports' MAC domains.
create_clock -name rx_clock -period $mac_period [get_ports {i_rx_clk[*]}]
create_clock -name tx_clock -period $mac_period [get_ports {i_tx_clk[*]}]
set_clock_uncertainty 100 [get_clocks {rx_clock tx_clock}]

# The MAC domains reach the core only through the Gray event count and the
# reset flag, each into the first flop of a synchronizer, so no timed path
# crosses between a MAC clock and the core clock.
set_clock_groups -asynchronous -group core_clock -group rx_clock -group tx_clock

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
