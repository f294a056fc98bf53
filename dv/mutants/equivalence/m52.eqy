[gold]
read_slang -DRO_PROOF_SIZE gold/rtl/ro_pkg.sv gold/rtl/ro_ingress.sv --top ro_ingress
prep -top ro_ingress

[gate]
read_slang -DRO_PROOF_SIZE gate/rtl/ro_pkg.sv gate/rtl/ro_ingress.sv --top ro_ingress
prep -top ro_ingress

# the held flag and the held xoff bit are proved as one piece, through head_xoff
[match ro_ingress]
gold-nomatch xbar_held_q
gold-nomatch xbar_held_xoff_q

[strategy pdr]
use sby
engine abc pdr

[script]
async2sync
