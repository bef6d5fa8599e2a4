ilc_csr_queue.sv
ilc_csr.sv
