`verilator_config
// Macro models are behavioural stand-ins and are not product RTL
lint_off -file "*rtl/models/*"
// The package holds constants for every unit, and each unit uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/ume_pkg.sv"
