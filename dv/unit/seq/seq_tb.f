-F rtl/common/common.f
-F rtl/seq/seq.f
dv/unit/seq/tb_seq.sv
