[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D ILC_FORMAL_SMALL ilc_pkg.sv ilc_fifo.sv ilc_ram_1r1w.sv ilc_mbx_pkg.sv ilc_mbx_copy.sv ilc_mbx_apply.sv ilc_mbx_regs.sv ilc_mbx.sv ilc_mbx_props.sv ilc_mbx_regs_props.sv --top ilc_mbx
hierarchy -top ilc_mbx
# Data stores, the map copy and the apply stream carry no state the
# properties depend on, and are cut.
cutpoint ilc_mbx/u_tags ilc_mbx/u_copy ilc_mbx/u_apply ilc_mbx_regs/u_synd ilc_mbx_regs/u_lambda ilc_mbx_regs/u_pos ilc_mbx_regs/u_map ilc_mbx_regs/w:bad_r ilc_mbx_regs/w:written_r
prep -top ilc_mbx

[files]
../../../rtl/common/ilc_pkg.sv
../../../rtl/common/ilc_fifo.sv
../../../rtl/common/ilc_ram_1r1w.sv
../../../rtl/mbx/ilc_mbx_pkg.sv
../../../rtl/mbx/ilc_mbx_copy.sv
../../../rtl/mbx/ilc_mbx_apply.sv
../../../rtl/mbx/ilc_mbx_regs.sv
../../../rtl/mbx/ilc_mbx.sv
ilc_mbx_props.sv
ilc_mbx_regs_props.sv
