ilc_rcv_pkg.sv
ilc_rcv_list.sv
ilc_rcv.sv
