ilc_pool.sv
