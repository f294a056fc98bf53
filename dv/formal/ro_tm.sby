[tasks]
credit
lists
accounting
top

[options]
credit: mode prove
lists: mode prove
lists: depth 3
accounting: mode bmc
accounting: depth 20
top: mode bmc
top: depth 16
timeout 600

[engines]
credit: abc pdr
lists: smtbmc yices
accounting: smtbmc bitwuzla
top: smtbmc bitwuzla

[script]
credit: read_slang -DRO_PROOF_SIZE -DRO_FORMAL_TARGET=ro_formal_scheduler -DRO_FORMAL_FREE_LISTS --top ro_formal_scheduler -f rtl/ro_tm.f ro_formal_scheduler.sv ro_formal_credit.sv
lists: read_slang -DRO_PROOF_SIZE -DRO_FORMAL_TARGET=ro_formal_scheduler -DRO_FORMAL_FREE_TABLES --top ro_formal_scheduler -f rtl/ro_tm.f ro_formal_scheduler.sv ro_formal_lists.sv
accounting: read_slang -DRO_PROOF_SIZE --top ro_formal_top -f rtl/ro_tm.f ro_formal_top.sv ro_formal_env.sv ro_formal_accounting.sv
top: read_slang -DRO_PROOF_SIZE --top ro_formal_top -f rtl/ro_tm.f ro_formal_top.sv ro_formal_env.sv ro_formal_contract.sv ro_formal_credit.sv ro_formal_lists.sv
credit: prep -top ro_formal_scheduler
lists: prep -top ro_formal_scheduler
accounting: prep -top ro_formal_top
top: prep -top ro_formal_top

[files]
rtl ../../rtl
credit: ro_formal_scheduler.sv
credit: ro_formal_credit.sv
lists: ro_formal_scheduler.sv
lists: ro_formal_lists.sv
accounting: ro_formal_top.sv
accounting: ro_formal_env.sv
accounting: ro_formal_accounting.sv
top: ro_formal_top.sv
top: ro_formal_env.sv
top: ro_formal_contract.sv
top: ro_formal_credit.sv
top: ro_formal_lists.sv
