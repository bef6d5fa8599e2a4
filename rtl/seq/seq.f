ilc_seq_eng.sv
ilc_seq_strm.sv
ilc_seq.sv
