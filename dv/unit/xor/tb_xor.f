-F rtl/common/common.f
-F rtl/xor/xor.f
dv/unit/xor/tb_xor.sv
