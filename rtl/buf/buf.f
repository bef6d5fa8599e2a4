ilc_buf.sv
