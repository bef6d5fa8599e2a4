-F rtl/common/common.f
-F rtl/csr/csr.f
dv/unit/csr/tb_csr.sv
