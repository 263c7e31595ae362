# Repair timing on the routed design

# Repair setup and hold on extracted parasitics, routing each round again
repair_routed_timing -extract_args "-ext_model_file $::env(RCX_RULES)"
