ilc_mbx_pkg.sv
ilc_mbx_share.sv
ilc_mbx_copy.sv
ilc_mbx_apply.sv
ilc_mbx_id.sv
ilc_mbx_loc.sv
ilc_mbx_regs.sv
ilc_mbx.sv
