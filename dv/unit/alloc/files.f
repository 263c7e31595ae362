rtl/sag_pkg.sv
rtl/sag_ram_sp.sv
rtl/sag_alloc_search.sv
rtl/sag_alloc_lane.sv
rtl/sag_alloc_seq.sv
rtl/sag_alloc.sv
dv/ram_models/fakeram_256x64.sv
dv/ram_models/fakeram7_256x32.sv
dv/unit/alloc/alloc_model_pkg.sv
dv/unit/alloc/tb_alloc.sv
