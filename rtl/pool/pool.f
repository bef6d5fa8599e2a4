ilc_chien_pkg.sv
ilc_chien_search.sv
ilc_chien_fix.sv
ilc_chien_rc.sv
ilc_chien.sv
ilc_bm.sv
ilc_pool.sv
