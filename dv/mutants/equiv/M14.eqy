# M14 hi_clamp compare, original against mutant

[options]

[gold]
read_slang -D SYNTHESIS gold/rtl/sag_pkg.sv gold/rtl/sag_ram_sp.sv gold/dv/ram_models/fakeram_256x64.sv gold/rtl/sag_alloc_search.sv gold/rtl/sag_alloc_lane.sv --top sag_alloc_lane
blackbox fakeram_256x64
prep -top sag_alloc_lane

[gate]
read_slang -D SYNTHESIS gate/rtl/sag_pkg.sv gate/rtl/sag_ram_sp.sv gate/dv/ram_models/fakeram_256x64.sv gate/rtl/sag_alloc_search.sv gate/rtl/sag_alloc_lane.sv --top sag_alloc_lane
blackbox fakeram_256x64
prep -top sag_alloc_lane

[strategy sat]
use sat
depth 5
