[tasks]
interlock
order
wait
sweep

[options]
mode prove
interlock: depth 10
order: depth 12
sweep: depth 12

[engines]
interlock: smtbmc yices
order: smtbmc yices
wait: abc pdr
sweep: smtbmc yices

[script]
interlock: read_slang -DSYNTHESIS -DFORMAL -DINTERLOCK --top sag_frer_fv sag_frer_pkg.sv sag_ram_sp.sv sag_frer_regs.sv sag_frer_sweep.sv sag_frer_arb.sv sag_frer_pipe.sv sag_frer_recover.sv sag_frer_top.sv sag_frer_fv.sv
order: read_slang -DSYNTHESIS -DFORMAL -DORDER --top sag_frer_fv sag_frer_pkg.sv sag_ram_sp.sv sag_frer_regs.sv sag_frer_sweep.sv sag_frer_arb.sv sag_frer_pipe.sv sag_frer_recover.sv sag_frer_top.sv sag_frer_fv.sv
wait: read_slang -DSYNTHESIS -DFORMAL -DWAIT --top sag_frer_fv sag_frer_pkg.sv sag_ram_sp.sv sag_frer_regs.sv sag_frer_sweep.sv sag_frer_arb.sv sag_frer_pipe.sv sag_frer_recover.sv sag_frer_top.sv sag_frer_fv.sv
sweep: read_slang -DSYNTHESIS -DFORMAL -DSWEEP --top sag_frer_fv sag_frer_pkg.sv sag_ram_sp.sv sag_frer_regs.sv sag_frer_sweep.sv sag_frer_arb.sv sag_frer_pipe.sv sag_frer_recover.sv sag_frer_top.sv sag_frer_fv.sv
prep -top sag_frer_fv
techmap t:$shiftx
setundef -anyseq

[files]
../rtl/sag_frer_pkg.sv
../rtl/sag_ram_sp.sv
../rtl/sag_frer_regs.sv
../rtl/sag_frer_sweep.sv
../rtl/sag_frer_arb.sv
../rtl/sag_frer_pipe.sv
../rtl/sag_frer_recover.sv
../rtl/sag_frer_top.sv
sag_frer_fv.sv
