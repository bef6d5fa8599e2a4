ilc_soft_pkg.sv
ilc_soft_pick.sv
ilc_soft_lane.sv
ilc_soft.sv
