rtl/ro_pkg.sv
rtl/ro_guard.sv
rtl/ro_csr.sv
dv/checkers/ro_guard_checker.sv
dv/checkers/ro_csr_checker.sv
dv/unit/guard/tb_guard.sv
