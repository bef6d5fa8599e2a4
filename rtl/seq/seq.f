ilc_seq_pkg.sv
ilc_seq_col.sv
ilc_seq_eng.sv
ilc_seq_strm.sv
ilc_seq_die.sv
ilc_seq_out.sv
ilc_seq_alloc.sv
ilc_seq_sched.sv
ilc_seq_xor.sv
ilc_seq_lease.sv
ilc_seq.sv
