ilc_wr.sv
