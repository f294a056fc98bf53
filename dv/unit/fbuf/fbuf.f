rtl/ro_pkg.sv
rtl/mem/model/fakeram7_256x256.sv
rtl/mem/model/fakeram7_256x32.sv
rtl/mem/ro_ram_sp.sv
rtl/common/ro_secded_pkg.sv
rtl/common/ro_secded_enc.sv
rtl/common/ro_secded_dec.sv
rtl/ro_fbuf_array.sv
rtl/ro_fbuf_alloc.sv
rtl/ro_fbuf_link.sv
rtl/ro_fbuf_pq.sv
rtl/ro_fbuf_read.sv
rtl/ro_fbuf_drain.sv
rtl/ro_fbuf.sv
dv/checkers/ro_fbuf_checker.sv
dv/unit/fbuf/tb_fbuf.sv
