[tasks]
prove8
bmc16

[options]
prove8: mode prove
prove8: depth 8
bmc16: mode bmc
bmc16: depth 10

[engines]
smtbmc yices

[script]
prove8: read_slang -D FORMAL -D ILC_FORMAL_SMALL ilc_pkg.sv ilc_buf_alloc.sv ilc_buf_alloc_props.sv -G NUM_FREE=2 -G SLOTS=8 -G RSV_BANK=1 --top ilc_buf_alloc
bmc16: read_slang -D FORMAL -D ILC_FORMAL_SMALL ilc_pkg.sv ilc_buf_alloc.sv ilc_buf_alloc_props.sv -G NUM_FREE=2 --top ilc_buf_alloc
prep -top ilc_buf_alloc

[files]
../../../rtl/common/ilc_pkg.sv
../../../rtl/buf/ilc_buf_alloc.sv
ilc_buf_alloc_props.sv
