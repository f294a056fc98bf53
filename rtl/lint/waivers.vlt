`verilator_config

// the synchronizer flops are cleared asynchronously and shift on the clock by design
lint_off -rule SYNCASYNCNET -file "*/ro_reset_sync.sv"
