rtl/sag_pkg.sv
rtl/sag_tx_sel.sv
dv/unit/tx_sel/tb_tx_sel.sv
