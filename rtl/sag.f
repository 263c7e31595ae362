sag_pkg.sv
sag_flt_pkg.sv
sag_ram_sp.sv
sag_ram_1r1w.sv
sag_regs_desc.sv
sag_regs_file.sv
sag_regs.sv
sag_commit_seq.sv
sag_validator_check.sv
sag_validator.sv
sag_sorter.sv
sag_alloc_search.sv
sag_alloc_lane.sv
sag_alloc_seq.sv
sag_alloc.sv
sag_gcl_lane.sv
sag_gcl_compiler.sv
sag_banks.sv
sag_cycle_timer.sv
sag_switchover.sv
sag_exec_pkg.sv
sag_port_exec_switch.sv
sag_port_exec.sv
sag_gate_unit.sv
sag_tx_sel.sv
sag_flt_arb.sv
sag_flt_pos.sv
sag_flt_inst.sv
sag_flt_state.sv
sag_ingress_filter.sv
sag_top.sv
