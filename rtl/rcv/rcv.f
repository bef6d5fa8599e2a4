ilc_rcv_pkg.sv
ilc_rcv_list.sv
ilc_rcv_rr.sv
ilc_rcv_step.sv
ilc_rcv_pick.sv
ilc_rcv_slot.sv
ilc_rcv.sv
