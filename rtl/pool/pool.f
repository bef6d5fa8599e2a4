ilc_chien_pkg.sv
ilc_pool_pkg.sv
ilc_chien_search.sv
ilc_chien_fix.sv
ilc_chien_rc.sv
ilc_chien.sv
ilc_bm.sv
ilc_pool_share.sv
ilc_pool_grant.sv
ilc_pool_apply.sv
ilc_pool_res.sv
ilc_pool_xor.sv
ilc_pool.sv
