-f dv/frer/files.f
dv/frer_small/tb_frer_small.sv
