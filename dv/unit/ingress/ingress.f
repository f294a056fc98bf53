rtl/ro_pkg.sv
rtl/ro_ingress.sv
dv/checkers/ro_ingress_checker.sv
dv/unit/ingress/tb_ingress.sv
