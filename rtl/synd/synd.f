ilc_synd.sv
