rtl/sag_pkg.sv
rtl/sag_ram_sp.sv
rtl/sag_sorter.sv
dv/ram_models/fakeram_256x64.sv
dv/unit/sorter/tb_sort_harness.sv
dv/unit/sorter/tb_sorter.sv
