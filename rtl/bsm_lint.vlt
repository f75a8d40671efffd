`verilator_config
// The package defines every shared size and type, and each build uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/bsm_pkg.sv"
