`verilator_config

// the package holds parameters for units that are not built yet
lint_off -rule UNUSEDPARAM -file "*/ro_pkg.sv"

// the synchronizer flops are cleared asynchronously and shift on the clock by design
lint_off -rule SYNCASYNCNET -file "*/ro_reset_sync.sv"
