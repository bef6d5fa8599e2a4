ilc_xor.sv
