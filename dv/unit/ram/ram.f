rtl/common/ilc_ram_rdmux.sv
rtl/common/ilc_ram_1p.sv
rtl/common/ilc_ram_1r1w.sv
dv/unit/ram/tb_ram.sv
