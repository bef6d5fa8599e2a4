-F rtl/common/common.f
-F rtl/buf/buf.f
dv/unit/buf/tb_buf.sv
