`verilator_config

// Package constants serve every unit, and one unit's lint sees only the ones it uses
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDPARAM -file "*rtl/common/mcx_ram_macro_pkg.sv"
