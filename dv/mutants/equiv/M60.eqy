# M60 answer tag mask compare, original against mutant

[options]

[gold]
read_slang -D SYNTHESIS gold/rtl/sag_frer_pkg.sv gold/rtl/sag_frer_recover.sv --top sag_frer_recover
prep -top sag_frer_recover

[gate]
read_slang -D SYNTHESIS gate/rtl/sag_frer_pkg.sv gate/rtl/sag_frer_recover.sv --top sag_frer_recover
prep -top sag_frer_recover

[strategy sat]
use sat
depth 5
