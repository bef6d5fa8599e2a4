ilc_buf_alloc.sv
ilc_buf_fill.sv
ilc_buf_banks.sv
ilc_buf_stores.sv
ilc_buf_soft_alloc.sv
ilc_buf_soft.sv
ilc_buf.sv
