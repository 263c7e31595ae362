# Align the port clock with the clock tree

# Give the port clock the median latency of the registers at the slow corner,
# so that a neighbour clocked by the same tree sees the port budgets
set arrivals {}
foreach pin [all_registers -clock core_clock -clock_pins] {
  lappend arrivals [get_property $pin arrival_max_rise]
}
set arrivals [lsort -real $arrivals]
set port_latency [lindex $arrivals [expr { [llength $arrivals] / 2 }]]
puts "port_clock latency [format %.1f $port_latency] ps from [llength $arrivals] register clock pins"
set_clock_latency -source $port_latency [get_clocks port_clock]
