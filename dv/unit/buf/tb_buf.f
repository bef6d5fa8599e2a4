-F rtl/common/common.f
-F rtl/buf/buf.f
dv/formal/buf/ilc_buf_alloc_props.sv
dv/formal/buf/ilc_buf_soft_alloc_props.sv
dv/unit/buf/tb_buf.sv
