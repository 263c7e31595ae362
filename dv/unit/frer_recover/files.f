rtl/sag_frer_pkg.sv
rtl/sag_frer_recover.sv
dv/frer/sag_frer_ref_pkg.sv
dv/unit/frer_recover/tb_frer_recover.sv
