rtl/ro_pkg.sv
rtl/common/ro_secded_pkg.sv
rtl/common/ro_secded_enc.sv
rtl/common/ro_secded_dec.sv
rtl/common/ro_crc32.sv
rtl/common/ro_crc8.sv
rtl/mem/model/fakeram7_256x256.sv
rtl/mem/model/fakeram7_256x32.sv
rtl/mem/model/fakeram7_64x256.sv
rtl/mem/ro_ram_sp.sv
rtl/ro_egress.sv
rtl/ro_guard.sv
dv/checkers/ro_egress_checker.sv
dv/checkers/ro_guard_checker.sv
dv/unit/egress/tb_egress.sv
