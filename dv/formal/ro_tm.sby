[tasks]
credit
lists
accounting
accounting_induction
buffer fbuf
buffer_pdr fbuf
queues
top
replay
replay_copy
secded

[options]
credit: mode prove
lists: mode prove
lists: depth 3
accounting: mode bmc
accounting: depth 18
accounting_induction: mode prove
accounting_induction: depth 1
buffer: mode prove
buffer: depth 1
buffer_pdr: mode prove
queues: mode prove
queues: depth 3
top: mode bmc
top: depth 16
replay: mode prove
replay_copy: mode bmc
replay_copy: depth 14
secded: mode prove
timeout 1200

[engines]
credit: abc pdr
lists: smtbmc yices
accounting: smtbmc bitwuzla
accounting_induction: smtbmc yices
buffer: smtbmc yices
buffer_pdr: abc pdr
queues: smtbmc yices
top: smtbmc bitwuzla
replay: abc pdr
replay_copy: abc bmc3
secded: abc pdr

[script]
credit: read_slang -DRO_PROOF_SIZE -DRO_FORMAL_TARGET=ro_formal_scheduler -DRO_FORMAL_FREE_LISTS --top ro_formal_scheduler -f rtl/ro_tm.f ro_formal_scheduler.sv ro_formal_credit.sv ro_formal_faults.sv
lists: read_slang -DRO_PROOF_SIZE -DRO_FORMAL_TARGET=ro_formal_scheduler -DRO_FORMAL_FREE_TABLES --top ro_formal_scheduler -f rtl/ro_tm.f ro_formal_scheduler.sv ro_formal_lists.sv
accounting: read_slang -DRO_PROOF_SIZE --top ro_formal_top -f rtl/ro_tm.f ro_formal_top.sv ro_formal_env.sv ro_formal_accounting.sv
accounting_induction: read_slang -DRO_PROOF_SIZE -DRO_FORMAL_NO_ROUNDS --top ro_formal_top -f rtl/ro_tm.f ro_formal_top.sv ro_formal_env.sv ro_formal_contract.sv ro_formal_lists.sv ro_formal_accounting.sv ro_accounting_state.sv ro_formal_buffer.sv
fbuf: read_slang -DRO_PROOF_SIZE --top ro_formal_fbuf -f rtl/ro_tm.f ro_formal_fbuf.sv ro_formal_accounting.sv ro_accounting_state.sv ro_formal_buffer.sv
queues: read_slang -DRO_PROOF_SIZE -DRO_FORMAL_TARGET=ro_formal_scheduler -DRO_FORMAL_FREE_TABLES -DRO_FORMAL_QUEUE_HEADS --top ro_formal_scheduler -f rtl/ro_tm.f ro_formal_scheduler.sv ro_formal_lists.sv
top: read_slang -DRO_PROOF_SIZE --top ro_formal_top -f rtl/ro_tm.f ro_formal_top.sv ro_formal_env.sv ro_formal_contract.sv ro_formal_credit.sv ro_formal_lists.sv
replay: read_slang -DRO_PROOF_SIZE --top ro_formal_egress -f rtl/ro_tm.f ro_formal_egress.sv ro_formal_replay.sv
replay_copy: read_slang -DRO_PROOF_SIZE -DRO_FORMAL_REPLAY_COPY --top ro_formal_egress -f rtl/ro_tm.f ro_formal_egress.sv ro_formal_replay.sv
secded: read_slang -DRO_PROOF_SIZE --top ro_formal_secded -f rtl/ro_tm.f ro_formal_secded.sv
credit: prep -flatten -top ro_formal_scheduler
credit: cutpoint w:u_flowtab.u_credit_ram.store_rdata w:u_flowtab.u_phi_ram.store_rdata
lists: prep -top ro_formal_scheduler
accounting: prep -top ro_formal_top
accounting_induction: prep -flatten -top ro_formal_top
accounting_induction: cutpoint w:u_tm.u_fbuf.g_bank*.u_ram.store_rdata w:u_tm.u_ingress.parity_bad_s1
accounting_induction: cutpoint w:u_tm.egr_fbuf_read_ok w:u_tm.guard_fbuf_stall_stomp w:u_tm.csr_cfg
accounting_induction: cutpoint w:u_tm.flowtab_ebrr_* w:u_tm.sched_csr_quantum_read_value
fbuf: prep -flatten -top ro_formal_fbuf
fbuf: cutpoint w:u_fbuf.g_bank*.u_ram.store_rdata w:u_ingress.parity_bad_s1
fbuf: cutpoint w:u_fbuf.word_corrected_s4 w:u_fbuf.word_uncorrectable_s4 w:u_fbuf.corrected_data_s4
fbuf: cutpoint w:u_fbuf.scrub_word_corrected w:u_fbuf.scrub_word_uncorrectable w:u_fbuf.scrub_corrected_data
queues: prep -flatten -top ro_formal_scheduler
queues: chformal -assert2assume a:src=*ro_formal_lists.sv*
top: prep -top ro_formal_top
replay: prep -top ro_formal_egress
replay_copy: prep -top ro_formal_egress
secded: prep -top ro_formal_secded

[files]
rtl ../../rtl
credit: ro_formal_scheduler.sv
credit: ro_formal_credit.sv
credit: ro_formal_faults.sv
lists: ro_formal_scheduler.sv
lists: ro_formal_lists.sv
accounting: ro_formal_top.sv
accounting: ro_formal_env.sv
accounting: ro_formal_accounting.sv
accounting_induction: ro_formal_top.sv
accounting_induction: ro_formal_env.sv
accounting_induction: ro_formal_contract.sv
accounting_induction: ro_formal_lists.sv
accounting_induction: ro_formal_accounting.sv
accounting_induction: ro_accounting_state.sv ../checkers/ro_accounting_state.sv
accounting_induction: ro_formal_buffer.sv
fbuf: ro_formal_fbuf.sv
fbuf: ro_formal_accounting.sv
fbuf: ro_accounting_state.sv ../checkers/ro_accounting_state.sv
fbuf: ro_formal_buffer.sv
queues: ro_formal_scheduler.sv
queues: ro_formal_lists.sv
top: ro_formal_top.sv
top: ro_formal_env.sv
top: ro_formal_contract.sv
top: ro_formal_credit.sv
top: ro_formal_lists.sv
replay: ro_formal_egress.sv
replay: ro_formal_replay.sv
replay_copy: ro_formal_egress.sv
replay_copy: ro_formal_replay.sv
secded: ro_formal_secded.sv
