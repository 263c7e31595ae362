-f dv/ptp/files.f
dv/ptp_small/tb_ptp_small.sv
