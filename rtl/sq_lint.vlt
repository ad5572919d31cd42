`verilator_config

// package constants are shared by every unit and no single unit uses all of them
lint_off -rule UNUSEDPARAM -file "*/sq_pkg.sv"
