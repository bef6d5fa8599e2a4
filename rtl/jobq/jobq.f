ilc_jobq.sv
