[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DINVARIANT --top sag_banks_fv sag_pkg.sv sag_ram_sp.sv fakeram_256x64.sv sag_banks.sv sag_banks_fv.sv
prep -top sag_banks_fv

[files]
../rtl/sag_pkg.sv
../rtl/sag_ram_sp.sv
../dv/ram_models/fakeram_256x64.sv
../rtl/sag_banks.sv
sag_banks_fv.sv
