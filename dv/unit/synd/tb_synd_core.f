-F rtl/common/common.f
dv/unit/synd/synd_ref.c
dv/unit/synd/tb_synd_core.sv
