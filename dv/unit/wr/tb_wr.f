rtl/common/ilc_pkg.sv
rtl/common/ilc_fifo.sv
-F rtl/wr/wr.f
dv/unit/wr/tb_wr.sv
