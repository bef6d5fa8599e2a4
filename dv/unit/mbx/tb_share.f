rtl/common/ilc_pkg.sv
rtl/mbx/ilc_mbx_share.sv
dv/unit/mbx/tb_share.sv
