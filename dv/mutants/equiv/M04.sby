# M04 descriptor write never meets the modified clear
# Run from the repository root: sby -f --prefix build/mutants/formal/M04 dv/mutants/equiv/M04.sby
# The cover task shows that both events are reachable, so the proof is not vacuous.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS sag_pkg.sv sag_ram_sp.sv fakeram_256x128.sv sag_regs_desc.sv sag_regs_file.sv sag_regs.sv sag_commit_seq.sv M04_harness.sv --top m04_top
hierarchy -top m04_top
# Free every undriven net before prep, which would fold it to a constant
setundef -undriven -anyseq
prep -top m04_top

[files]
rtl/sag_pkg.sv
rtl/sag_ram_sp.sv
dv/ram_models/fakeram_256x128.sv
rtl/sag_regs_desc.sv
rtl/sag_regs_file.sv
rtl/sag_regs.sv
rtl/sag_commit_seq.sv
dv/mutants/equiv/M04_harness.sv
