rtl/sag_frer_pkg.sv
rtl/sag_frer_regs.sv
rtl/sag_frer_sweep.sv
dv/unit/frer_regs/tb_frer_regs_harness.sv
dv/unit/frer_regs/tb_frer_regs.sv
