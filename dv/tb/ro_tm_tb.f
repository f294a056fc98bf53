-f rtl/ro_tm.f
-f dv/checkers/checkers.f
dv/model/ro_sample_pkg.sv
dv/model/ro_ref_pkg.sv
dv/tb/ro_tb_pkg.sv
dv/tb/ro_tm_tb.sv
