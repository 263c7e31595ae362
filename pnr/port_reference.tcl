# Count the port delays from a register of the clock tree

# Pick the register clock pin of median latency at the slow corner
set arrivals {}
foreach pin [all_registers -clock core_clock -clock_pins] {
  lappend arrivals [list [get_property $pin arrival_max_rise] [get_full_name $pin]]
}
set arrivals [lsort -real -index 0 $arrivals]
lassign [lindex $arrivals [expr { [llength $arrivals] / 2 }]] latency reference
puts "port reference $reference, [format %.1f $latency] ps at the slow corner,\
  median of [llength $arrivals] register clock pins"

# Read the port delays back as the SDC gave them
set saved [file join $::env(OBJECTS_DIR) port_delays.sdc]
write_sdc -no_timestamp $saved
set channel [open $saved]
set delays {}
foreach line [split [read $channel] "\n"] {
  if { [regexp {^set_(input|output)_delay .*-clock \[get_clocks \{core_clock\}\]} $line] } {
    lappend delays $line
  }
}
close $channel
if { [llength $delays] == 0 } {
  error "port_reference: no port delay on core_clock to move"
}

# Set them again from the reference pin, which both corners time on their own
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
unset_input_delay -clock core_clock $inputs
unset_output_delay -clock core_clock [all_outputs]
set clock_args {-clock [get_clocks {core_clock}]}
set reference_args "$clock_args -reference_pin \[get_pins \{$reference\}\]"
foreach line $delays {
  eval [string map [list $clock_args $reference_args] $line]
}
puts "port reference: [llength $delays] port delays moved"
