ilc_pkg.sv
ilc_fifo.sv
ilc_ram_rdmux.sv
ilc_ram_1p.sv
ilc_ram_1r1w.sv
ilc_wdrr.sv
ilc_synd_core.sv
