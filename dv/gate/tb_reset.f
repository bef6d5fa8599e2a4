-f rtl/ilc.f
dv/gate/tb_reset.sv
