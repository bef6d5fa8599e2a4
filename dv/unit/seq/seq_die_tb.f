-F rtl/common/common.f
rtl/seq/ilc_seq_pkg.sv
rtl/seq/ilc_seq_die.sv
dv/unit/seq/tb_seq_die.sv
