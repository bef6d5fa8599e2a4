ilc_rcv.sv
