rtl/sag_ptp_pkg.sv
rtl/sag_ptp_sync_table.sv
rtl/sag_ptp_gain_mult.sv
rtl/sag_ptp_servo.sv
dv/ptp/sag_ptp_ref_pkg.sv
dv/unit/ptp_servo/tb_ptp_servo.sv
