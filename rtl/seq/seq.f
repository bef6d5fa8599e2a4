ilc_seq.sv
