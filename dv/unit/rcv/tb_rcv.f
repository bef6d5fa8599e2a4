rtl/common/ilc_pkg.sv
rtl/common/ilc_fifo.sv
-F rtl/rcv/rcv.f
dv/unit/rcv/tb_rcv.sv
