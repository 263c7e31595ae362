sag_ptp_pkg.sv
sag_ram_sp.sv
sag_sync.sv
sag_ptp_regs.sv
sag_ptp_clock.sv
sag_ptp_event_sync.sv
sag_ptp_tsu.sv
sag_ptp_records.sv
sag_ptp_sync_table.sv
sag_ptp_gain_mult.sv
sag_ptp_servo.sv
sag_ptp_top.sv
