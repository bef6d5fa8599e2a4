ilc_wr_pkg.sv
ilc_wr_plan.sv
ilc_wr_rd.sv
ilc_wr_beat.sv
ilc_wr_resp.sv
ilc_wr.sv
