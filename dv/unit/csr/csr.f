rtl/ro_pkg.sv
rtl/ro_csr.sv
dv/checkers/ro_csr_checker.sv
dv/unit/csr/tb_csr.sv
