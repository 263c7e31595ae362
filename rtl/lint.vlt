`verilator_config
// The macro models are outside the shipped RTL
lint_off -file "*/dv/ram_models/*"
