rtl/common/ilc_pkg.sv
rtl/pool/ilc_bm.sv
dv/unit/bm/bm_ref.c
dv/unit/bm/tb.sv
