rtl/sag_ptp_pkg.sv
rtl/sag_ram_sp.sv
rtl/sag_ptp_regs.sv
rtl/sag_ptp_clock.sv
rtl/sag_ptp_event_sync.sv
rtl/sag_ptp_tsu.sv
rtl/sag_ptp_records.sv
rtl/sag_ptp_sync_table.sv
rtl/sag_ptp_gain_mult.sv
rtl/sag_ptp_servo.sv
rtl/sag_ptp_top.sv
dv/ram_models/fakeram7_2048x39.sv
dv/ram_models/fakeram7_256x256.sv
dv/ram_models/fakeram7_256x32.sv
dv/ram_models/fakeram7_64x256.sv
dv/ram_models/fakeram_256x128.sv
dv/ram_models/fakeram_256x64.sv
dv/ram_models/fakeregfile_64x64.sv
dv/tb/tb_apb_master.sv
--timescale 1ps/1ps
+incdir+dv/ptp
dv/ptp/tb_ptp_bench_pkg.sv
dv/ptp/sag_ptp_ref_pkg.sv
dv/ptp/sag_sync.sv
dv/ptp/tb_ptp_mac.sv
dv/ptp/tb_ptp_grandmaster.sv
dv/ptp/tb_ptp_top.sv
