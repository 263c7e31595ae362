rtl/sag_pkg.sv
rtl/sag_flt_pkg.sv
rtl/sag_ram_sp.sv
rtl/sag_flt_arb.sv
rtl/sag_flt_pos.sv
rtl/sag_flt_inst.sv
rtl/sag_flt_state.sv
rtl/sag_ingress_filter.sv
dv/ram_models/fakeram7_256x256.sv
dv/ram_models/fakeram_256x64.sv
dv/unit/filter/tb_filter.sv
