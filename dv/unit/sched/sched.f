rtl/ro_pkg.sv
rtl/mem/model/fakeregfile_128x64.sv
rtl/mem/ro_ram_1r1w.sv
rtl/ro_alist.sv
rtl/ro_flowtab.sv
rtl/ro_ebrr.sv
dv/checkers/ro_alist_checker.sv
dv/checkers/ro_flowtab_checker.sv
dv/checkers/ro_ebrr_checker.sv
dv/unit/sched/tb_sched.sv
