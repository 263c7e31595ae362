# Time the reset paths

# Drop the reset exception of the SDC now that placement has buffered the net
unset_path_exceptions -from [get_ports i_rst_n]
