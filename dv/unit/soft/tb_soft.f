-F rtl/common/common.f
-F rtl/soft/soft.f
dv/unit/soft/tb_soft.sv
