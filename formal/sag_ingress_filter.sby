[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 48

[engines]
smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -DINVARIANT --top sag_ingress_filter_fv sag_pkg.sv sag_flt_pkg.sv sag_ram_sp.sv sag_flt_arb.sv sag_flt_pos.sv sag_flt_inst.sv sag_flt_state.sv sag_ingress_filter.sv sag_ingress_filter_fv.sv
bmc: read_slang -DSYNTHESIS -DFORMAL --top sag_ingress_filter_fv sag_pkg.sv sag_flt_pkg.sv sag_ram_sp.sv sag_flt_arb.sv sag_flt_pos.sv sag_flt_inst.sv sag_flt_state.sv sag_ingress_filter.sv sag_ingress_filter_fv.sv
prep -top sag_ingress_filter_fv

[files]
../rtl/sag_pkg.sv
../rtl/sag_flt_pkg.sv
../rtl/sag_ram_sp.sv
../rtl/sag_flt_arb.sv
../rtl/sag_flt_pos.sv
../rtl/sag_flt_inst.sv
../rtl/sag_flt_state.sv
../rtl/sag_ingress_filter.sv
sag_ingress_filter_fv.sv
