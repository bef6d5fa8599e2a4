-F rtl/common/common.f
-F rtl/mbx/mbx.f
dv/unit/mbx/tb.sv
