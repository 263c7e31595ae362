rtl/sag_pkg.sv
rtl/sag_validator_check.sv
rtl/sag_validator.sv
dv/unit/validator/tb_val_harness.sv
dv/unit/validator/tb_validator.sv
