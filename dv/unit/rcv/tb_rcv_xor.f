rtl/common/ilc_pkg.sv
rtl/common/ilc_fifo.sv
-F rtl/rcv/rcv.f
dv/formal/rcv/ilc_rcv_ends.sv
dv/formal/rcv/ilc_rcv_steps.sv
dv/unit/rcv/tb_rcv_bind.sv
dv/unit/rcv/tb_rcv_xor.sv
