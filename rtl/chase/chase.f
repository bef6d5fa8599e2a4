ilc_chase_pkg.sv
ilc_chase_dist.sv
ilc_chase.sv
