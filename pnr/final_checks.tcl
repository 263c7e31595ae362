# Sign-off figures of the routed design

# Write one labelled section
proc signoff_section { channel name command } {
  with_output_to_variable text $command
  puts $channel "== $name"
  puts $channel [string trim $text]
}

set signoff_file [open [file join $::env(REPORTS_DIR) 6_signoff.rpt] w]

# Report the worst end and every failing end of each check at each corner
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    signoff_section $signoff_file "$check $corner worst" \
      "report_checks -path_delay $delay -scenes $corner -group_path_count 1 -format end"
    signoff_section $signoff_file "$check $corner failing" \
      "report_check_types -${delay}_delay -violators -scenes $corner -format end"
  }
}

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] != "SIGNAL" } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $signoff_file "== unrouted nets\n$unrouted"

# Count antenna violations
check_antennas
puts $signoff_file "== antenna nets\n[ant::antenna_violation_count]"

close $signoff_file
