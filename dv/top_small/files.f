-F rtl/sag.f
dv/ram_models/fakeram7_2048x39.sv
dv/ram_models/fakeram7_256x256.sv
dv/ram_models/fakeram7_256x32.sv
dv/ram_models/fakeram_256x128.sv
dv/ram_models/fakeram_256x64.sv
dv/ram_models/fakeregfile_64x64.sv
+incdir+dv/tb
+incdir+dv/tests
dv/tb/sag_ref_pkg.sv
dv/tb/sag_gen_pkg.sv
dv/tb/tb_apb_master.sv
dv/tb/tb_ptp_source.sv
dv/tb/tb_qm_model.sv
dv/tb/tb_parser_model.sv
dv/tb/tb_mm_model.sv
dv/tb/tb_top.sv
dv/top_small/tb_top_small.sv
