-f dv/tb/files.f
dv/top_small/tb_top_small.sv
