[tasks]
n2
n2_free
n4
n4_free

[options]
mode prove
n2_free: depth 8
n4_free: depth 12

[engines]
n2: abc pdr
n4: abc pdr
n2_free: smtbmc yices
n4_free: smtbmc yices

[script]
n2: read_slang -DSYNTHESIS -DFORMAL -G N=2 --top sag_flt_arb_fv sag_flt_arb.sv sag_flt_arb_fv.sv
n2_free: read_slang -DSYNTHESIS -DFORMAL -DSLOT_FREE -G N=2 --top sag_flt_arb_fv sag_flt_arb.sv sag_flt_arb_fv.sv
n4: read_slang -DSYNTHESIS -DFORMAL -G N=4 --top sag_flt_arb_fv sag_flt_arb.sv sag_flt_arb_fv.sv
n4_free: read_slang -DSYNTHESIS -DFORMAL -DSLOT_FREE -G N=4 --top sag_flt_arb_fv sag_flt_arb.sv sag_flt_arb_fv.sv
prep -top sag_flt_arb_fv

[files]
../rtl/sag_flt_arb.sv
sag_flt_arb_fv.sv
