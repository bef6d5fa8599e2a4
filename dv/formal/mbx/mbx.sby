[tasks]
bmc
reach

[options]
bmc: mode bmc
bmc: depth 15
reach: mode cover
reach: depth 14

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D ILC_FORMAL_SMALL ilc_pkg.sv ilc_fifo.sv ilc_ram_rdmux.sv ilc_ram_1r1w.sv ilc_mbx_pkg.sv ilc_mbx_copy.sv ilc_mbx_apply.sv ilc_mbx_regs.sv ilc_mbx_id.sv ilc_mbx_loc.sv ilc_mbx.sv ilc_mbx_props.sv ilc_mbx_regs_props.sv --top ilc_mbx
hierarchy -top ilc_mbx
# The data stores, the map copy and the apply stream carry no state the
# properties depend on. Their outputs are cut by wire name, because the
# reader flattens the hierarchy.
cutpoint ilc_mbx/w:copy_done ilc_mbx/w:copy_mslot ilc_mbx/w:map_we ilc_mbx/w:map_waddr ilc_mbx/w:map_wdata ilc_mbx/w:o_cr_valid ilc_mbx/w:o_cr_req
cutpoint ilc_mbx/w:o_apply_valid ilc_mbx/w:o_apply_slot ilc_mbx/w:o_apply_pos_valid ilc_mbx/w:o_apply_pos ilc_mbx/w:o_apply_pos_last ilc_mbx/w:pos_req ilc_mbx/w:pos_raddr
cutpoint ilc_mbx/w:u_id.tag_word ilc_mbx/w:u_regs.synd_word ilc_mbx/w:u_regs.lambda_word ilc_mbx/w:u_regs.pos_word ilc_mbx/w:u_regs.map_word ilc_mbx/w:u_regs.list_bad
prep -top ilc_mbx

[files]
../../../rtl/common/ilc_pkg.sv
../../../rtl/common/ilc_fifo.sv
../../../rtl/common/ilc_ram_rdmux.sv
../../../rtl/common/ilc_ram_1r1w.sv
../../../rtl/mbx/ilc_mbx_pkg.sv
../../../rtl/mbx/ilc_mbx_copy.sv
../../../rtl/mbx/ilc_mbx_apply.sv
../../../rtl/mbx/ilc_mbx_regs.sv
../../../rtl/mbx/ilc_mbx_id.sv
../../../rtl/mbx/ilc_mbx_loc.sv
../../../rtl/mbx/ilc_mbx.sv
ilc_mbx_props.sv
ilc_mbx_regs_props.sv
