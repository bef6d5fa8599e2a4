ilc_jobq_pkg.sv
ilc_jobq_fetch.sv
ilc_jobq_seg.sv
ilc_jobq_tab_entry.sv
ilc_jobq_tab_list.sv
ilc_jobq_tab.sv
ilc_jobq_evt.sv
ilc_jobq_cpl.sv
ilc_jobq.sv
