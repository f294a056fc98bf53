-f rtl/ro_tm.f
-f dv/checkers/checkers.f
+incdir+dv/tb/components
+incdir+dv/tb/tests
dv/model/ro_sample_pkg.sv
dv/model/ro_ref_pkg.sv
dv/tb/ro_tb_pkg.sv
dv/tb/components/ro_tb_env_pkg.sv
dv/tb/components/ro_tb_apb.sv
dv/tb/ro_tm_tb.sv
