# M39 register read compare, original against mutant

[options]

[gold]
read_slang -D SYNTHESIS gold/rtl/sag_frer_pkg.sv gold/rtl/sag_frer_regs.sv --top sag_frer_regs
prep -top sag_frer_regs

[gate]
read_slang -D SYNTHESIS gate/rtl/sag_frer_pkg.sv gate/rtl/sag_frer_regs.sv --top sag_frer_regs
prep -top sag_frer_regs

# Compare the read value where it leaves the unit, not the decode default inside it
[match sag_frer_regs]
gold-nomatch reg_rdata
gold-nomatch reg_hit
gold-nomatch reg_ro
gold-nomatch err
gate-nomatch reg_rdata
gate-nomatch reg_hit
gate-nomatch reg_ro
gate-nomatch err

[strategy sat]
use sat
depth 5
