dv/checkers/ro_ingress_checker.sv
dv/checkers/ro_fbuf_checker.sv
dv/checkers/ro_egress_checker.sv
dv/checkers/ro_guard_checker.sv
dv/checkers/ro_csr_checker.sv
dv/checkers/ro_flowtab_checker.sv
dv/checkers/ro_alist_checker.sv
dv/checkers/ro_ebrr_checker.sv
dv/checkers/ro_tm_checker.sv
dv/checkers/ro_cover.sv
dv/checkers/ro_accounting_state.sv
dv/checkers/ro_accounting_checker.sv
