rtl/sag_pkg.sv
rtl/sag_ram_sp.sv
rtl/sag_regs_desc.sv
rtl/sag_regs_file.sv
rtl/sag_regs.sv
rtl/sag_commit_seq.sv
dv/ram_models/fakeram_256x128.sv
dv/unit/regs/tb_regs.sv
