rtl/sag_pkg.sv
rtl/sag_ram_sp.sv
rtl/sag_gcl_lane.sv
rtl/sag_gcl_compiler.sv
rtl/sag_banks.sv
dv/ram_models/fakeram7_2048x39.sv
dv/ram_models/fakeram_256x64.sv
dv/unit/gcl/gcl_model_pkg.sv
dv/unit/gcl/tb_gcl.sv
