# Ideal-clock timing of a synthesized netlist: NETLIST TOP SDC LIBRARY...

lassign $argv netlist top sdc
foreach library [lrange $argv 3 end] {
  read_liberty $library
}
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc

# Report the latest ends and the latest path
report_checks -path_count 10 -format end
report_checks

# Report every path between two clocks, which a delay limit can time
foreach launch [all_clocks] {
  foreach capture [all_clocks] {
    if {$launch eq $capture} {
      continue
    }
    puts "paths from [get_full_name $launch] to [get_full_name $capture]"
    report_checks -from $launch -to $capture -path_count 1000
  }
}

# Report the worst slack
report_worst_slack
