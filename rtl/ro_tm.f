rtl/ro_pkg.sv
rtl/common/ro_reset_sync.sv
rtl/common/ro_secded_pkg.sv
rtl/common/ro_secded_enc.sv
rtl/common/ro_secded_dec.sv
rtl/common/ro_crc32.sv
rtl/common/ro_crc8.sv
rtl/mem/model/fakeram7_256x256.sv
rtl/mem/model/fakeram7_256x32.sv
rtl/mem/model/fakeram7_64x256.sv
rtl/mem/model/fakeregfile_128x64.sv
rtl/mem/ro_ram_sp.sv
rtl/mem/ro_ram_1r1w.sv
rtl/ro_ingress.sv
rtl/ro_fbuf_array.sv
rtl/ro_fbuf_alloc.sv
rtl/ro_fbuf_link.sv
rtl/ro_fbuf_pq.sv
rtl/ro_fbuf_read.sv
rtl/ro_fbuf_drain.sv
rtl/ro_fbuf.sv
rtl/ro_flowtab.sv
rtl/ro_alist.sv
rtl/ro_ebrr.sv
rtl/ro_egress.sv
rtl/ro_guard.sv
rtl/ro_csr.sv
rtl/ro_tm.sv
