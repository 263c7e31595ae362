# M38 register read compare, original against mutant

[options]

[gold]
read_slang -D SYNTHESIS gold/rtl/sag_frer_pkg.sv gold/rtl/sag_frer_regs.sv --top sag_frer_regs
prep -top sag_frer_regs

[gate]
read_slang -D SYNTHESIS gate/rtl/sag_frer_pkg.sv gate/rtl/sag_frer_regs.sv --top sag_frer_regs
prep -top sag_frer_regs

[strategy sat]
use sat
depth 5
