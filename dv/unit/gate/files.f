rtl/sag_pkg.sv
rtl/sag_cycle_timer.sv
rtl/sag_switchover.sv
rtl/sag_exec_pkg.sv
rtl/sag_port_exec_switch.sv
rtl/sag_port_exec.sv
rtl/sag_gate_unit.sv
dv/unit/gate/tb_gate_unit.sv
