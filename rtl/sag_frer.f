sag_frer_pkg.sv
sag_ram_sp.sv
sag_frer_regs.sv
sag_frer_sweep.sv
sag_frer_arb.sv
sag_frer_pipe.sv
sag_frer_recover.sv
sag_frer_top.sv
