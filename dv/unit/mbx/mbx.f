-F rtl/common/common.f
-F rtl/mbx/mbx.f
dv/formal/mbx/ilc_mbx_props.sv
dv/formal/mbx/ilc_mbx_regs_props.sv
dv/unit/mbx/tb.sv
