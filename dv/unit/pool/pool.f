-F rtl/common/common.f
-F rtl/pool/pool.f
dv/unit/bm/bm_ref.c
dv/unit/pool/tb.sv
