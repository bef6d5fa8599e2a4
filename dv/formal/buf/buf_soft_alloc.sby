[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL ilc_pkg.sv ilc_buf_soft_alloc.sv ilc_buf_soft_alloc_props.sv --top ilc_buf_soft_alloc
prep -top ilc_buf_soft_alloc

[files]
../../../rtl/common/ilc_pkg.sv
../../../rtl/buf/ilc_buf_soft_alloc.sv
ilc_buf_soft_alloc_props.sv
