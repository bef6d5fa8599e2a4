rtl/common/ilc_pkg.sv
rtl/common/ilc_fifo.sv
rtl/common/ilc_ram_rdmux.sv
rtl/common/ilc_ram_1r1w.sv
rtl/common/ilc_synd_core.sv
rtl/pool/ilc_chien_pkg.sv
rtl/pool/ilc_chien_search.sv
rtl/pool/ilc_chien_fix.sv
rtl/pool/ilc_chien_rc.sv
rtl/pool/ilc_chien.sv
dv/model/ilc_model.c
dv/unit/chien/chien_ref.c
dv/unit/chien/tb.sv
