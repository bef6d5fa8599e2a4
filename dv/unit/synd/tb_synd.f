-F rtl/common/common.f
-F rtl/synd/synd.f
dv/unit/synd/synd_ref.c
dv/unit/synd/tb_synd.sv
