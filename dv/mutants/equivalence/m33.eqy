[gold]
read_slang ro_pkg.sv ro_csr.sv --top ro_csr
prep -top ro_csr

[gate]
read_slang ro_pkg.sv ro_csr_mut.sv --top ro_csr_mut
rename ro_csr_mut ro_csr
prep -top ro_csr

[strategy simple]
use sat
depth 5

[script]
async2sync
