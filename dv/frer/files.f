-F rtl/sag_frer.f
dv/ram_models/fakeram_256x128.sv
dv/ram_models/fakeram7_256x256.sv
dv/tb/tb_apb_master.sv
--timescale 1ps/1ps
+incdir+dv/frer
dv/frer/sag_frer_ref_pkg.sv
dv/frer/tb_frer_parser.sv
dv/frer/tb_frer_top.sv
dv/frer/sag_frer_props.sv
dv/frer/sag_frer_bind.sv
