# Input to output paths of the synthesized sag_top

set netlist $::env(NETLIST)
set flow_home [expr {[info exists ::env(FLOW_HOME)] ? $::env(FLOW_HOME) : "/opt/orfs/flow"}]
set lib_dir $flow_home/platforms/asap7/lib/NLDM

if {![file exists $netlist]} {
  puts "io-paths: no netlist $netlist"
  exit 1
}

# Read the slow-corner cells and the macros
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  fakeram_256x128.lib
  fakeram_256x64.lib
  fakeram7_2048x39.lib
  fakeram7_256x32.lib
  fakeram7_256x256.lib
} {
  if {![file exists $lib_dir/$lib]} {
    puts "io-paths: no library $lib_dir/$lib"
    exit 1
  }
  read_liberty $lib_dir/$lib
}

puts "io-paths: reading $netlist"
read_verilog $netlist
link_design sag_top
read_sdc [file join [file dirname [info script]] sag_top.sdc]

set inputs [all_inputs]
set outputs [all_outputs]
puts "io-paths: [llength $inputs] input ports, [llength $outputs] output ports"
if {[llength $inputs] == 0 || [llength $outputs] == 0} {
  puts "io-paths: no ports found"
  exit 1
}

# Report constrained and unconstrained paths
report_checks -from $inputs -to $outputs -path_delay min_max -group_path_count 20
report_checks -from $inputs -to $outputs -unconstrained -path_delay min_max -group_path_count 20

# Trace an output net back through buffers and inverters to its flop
proc flop_driven {net depth} {
  foreach pin [get_pins -of_objects $net] {
    if {[get_property $pin direction] != "output"} {
      continue
    }
    set cell [get_cells -of_objects $pin]
    set ref [get_property $cell ref_name]
    if {[regexp {^(DFF|ASYNC_DFF)} $ref]} {
      return $ref
    }
    if {[regexp {^TIE} $ref]} {
      return "constant"
    }
    if {[regexp {^(BUF|INV|HB)} $ref] && $depth < 8} {
      foreach input [get_pins -of_objects $cell] {
        if {[get_property $input direction] == "input"} {
          return [flop_driven [get_nets -of_objects $input] [expr {$depth + 1}]]
        }
      }
    }
    return ""
  }
  return ""
}

# List paths and outputs that do not come from a flop, and fail on any
set found {}
foreach path_end [find_timing_paths -from $inputs -to $outputs -unconstrained \
                    -path_delay max -group_path_count 10000 -endpoint_path_count 1] {
  lappend found [get_full_name [$path_end pin]]
}
puts "io-paths: [llength $found] output ports reached from an input port"
foreach name $found {
  puts "io-paths:   $name"
}

set logic_driven {}
set constants 0
foreach port $outputs {
  set driver [flop_driven [get_nets [get_full_name $port]] 0]
  if {$driver == ""} {
    lappend logic_driven [get_full_name $port]
  } elseif {$driver == "constant"} {
    incr constants
  }
}
puts "io-paths: [llength $logic_driven] output ports driven by logic rather than a flop,\
  $constants tied to a constant"
foreach name $logic_driven {
  puts "io-paths:   $name"
}

if {[llength $found] != 0 || [llength $logic_driven] != 0} {
  puts "io-paths: FAIL"
  exit 1
}
puts "io-paths: PASS"
exit 0
