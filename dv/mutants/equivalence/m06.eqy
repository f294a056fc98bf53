# ro_tm with the guard, the registers and the reset synchronizer; the other units are black boxes
[gold]
read_slang -DRO_PROOF_SIZE --best-effort-hierarchy -F gold/ro_tm.f --top ro_tm
hierarchy -top ro_tm
blackbox ro_alist* ro_crc* ro_ebrr* ro_egress* ro_fbuf* ro_flowtab* ro_ingress* ro_ram* ro_secded*
flatten
prep -top ro_tm

[gate]
read_slang -DRO_PROOF_SIZE --best-effort-hierarchy -F gate/ro_tm.f --top ro_tm
hierarchy -top ro_tm
blackbox ro_alist* ro_crc* ro_ebrr* ro_egress* ro_fbuf* ro_flowtab* ro_ingress* ro_ram* ro_secded*
flatten
prep -top ro_tm

# the fatal flag of the guard and its copy in the registers are proved as one piece
[match ro_tm]
gold-nomatch u_guard.fatal_q
gold-nomatch *fatal_accounting
gold-nomatch u_csr.fatal_prev_q

[strategy pdr]
use sby
engine abc pdr

[script]
async2sync
