rtl/ro_pkg.sv
rtl/common/ro_secded_pkg.sv
-f dv/gate/macros.f
dv/model/ro_sample_pkg.sv
dv/model/ro_ref_pkg.sv
+incdir+dv/tb/components
+incdir+dv/tb/tests
dv/tb/ro_tb_pkg.sv
dv/tb/components/ro_tb_env_pkg.sv
dv/tb/components/ro_tb_apb.sv
dv/tb/ro_tm_tb.sv
dv/gate/ro_tm_gate.sv
