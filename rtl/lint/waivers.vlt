`verilator_config

// the package holds parameters for units that are not built yet
lint_off -rule UNUSEDPARAM -file "*/ro_pkg.sv"
