`verilator_config

// The package serves every unit, so a unit linted alone leaves most of its
// constants and types unused.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/skr_pkg.sv"
