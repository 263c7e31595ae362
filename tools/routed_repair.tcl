# Repair timing on the routed design

# Extract the routed wires and align the port clock with the routed tree
extract_parasitics -ext_model_file $::env(RCX_RULES)
source [file join $::env(PNR_DIR) port_latency.tcl]

# Repair setup and hold on extracted parasitics, routing each round again
repair_routed_timing -extract_args "-ext_model_file $::env(RCX_RULES)"
