[gold]
read_slang gold/rtl/ro_pkg.sv gold/rtl/ro_csr.sv --top ro_csr
prep -top ro_csr

[gate]
read_slang gate/rtl/ro_pkg.sv gate/rtl/ro_csr.sv --top ro_csr
prep -top ro_csr

[strategy pdr]
use sby
engine abc pdr

[script]
async2sync
