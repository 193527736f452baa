`verilator_config

// The package serves every unit, so a unit linted alone leaves most of its
// constants and types unused.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/skr_pkg.sv"

// The generated tables and the arithmetic package serve several units, so any
// one unit leaves some of their constants unused.
lint_off -rule UNUSEDPARAM -file "*/rtl/refine/skr_kp_tables_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/rtl/arith/skr_arith_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/rtl/refine/skr_refine_pkg.sv"

// A unit without a RAM wrapper reads the RAM package and uses none of its constants.
lint_off -rule UNUSEDPARAM -file "*/rtl/common/skr_ram_pkg.sv"

// The matcher's package serves every unit of the matcher, so a unit linted
// alone leaves most of its constants unused.
lint_off -rule UNUSEDPARAM -file "*/rtl/match/skr_match_pkg.sv"
