# Ideal-clock timing of a synthesized netlist: NETLIST TOP SDC LIBRARY...

lassign $argv netlist top sdc
foreach library [lrange $argv 3 end] {
  read_liberty $library
}
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc

# Report the latest ends, the latest path and the worst slack
report_checks -path_count 10 -format end
report_checks
report_worst_slack
