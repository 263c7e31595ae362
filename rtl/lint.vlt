`verilator_config
// The macro models are outside the shipped RTL
lint_off -file "*dv/ram_models/*"
// APB4 protection is ignored by the block
lint_off -rule UNUSEDSIGNAL -file "*rtl/sag_top.sv" -match "*i_pprot*"
// The bank pointer output serves only the unit's own assertions
lint_off -rule PINCONNECTEMPTY -file "*rtl/sag_top.sv" -match "*o_bank*"
// The package also holds constants that only the testbench reads
lint_off -rule UNUSEDPARAM -file "*rtl/sag_pkg.sv"
// The window length needs only bits 13:8 of the ns sum
lint_off -rule UNUSEDSIGNAL -file "*rtl/sag_pkg.sv" -match "*'ns'*"
// A RAM narrower than its macro leaves the upper read bits unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/sag_ram_sp.sv" -match "*'rd'*"
// The FRER package also holds constants of the other FRER units
lint_off -rule UNUSEDPARAM -file "*rtl/sag_frer_pkg.sv"
// The gPTP package also holds constants of the other gPTP units
lint_off -rule UNUSEDPARAM -file "*rtl/sag_ptp_pkg.sv"
