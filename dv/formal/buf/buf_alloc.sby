[options]
mode bmc
depth 10

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D ILC_FORMAL_SMALL ilc_pkg.sv ilc_buf_alloc.sv ilc_buf_alloc_props.sv -G NUM_FREE=2 --top ilc_buf_alloc
prep -top ilc_buf_alloc

[files]
../../../rtl/common/ilc_pkg.sv
../../../rtl/buf/ilc_buf_alloc.sv
ilc_buf_alloc_props.sv
