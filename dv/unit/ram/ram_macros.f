+define+ILC_MACROS
rtl/common/ilc_ram_rdmux.sv
rtl/common/ilc_ram_1p.sv
rtl/common/ilc_ram_1r1w.sv
-F rtl/macros/macros.f
dv/unit/ram/tb_ram.sv
