ilc_csr.sv
