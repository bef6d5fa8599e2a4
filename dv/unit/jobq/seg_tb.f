-F rtl/common/common.f
rtl/jobq/ilc_jobq_pkg.sv
rtl/jobq/ilc_jobq_seg.sv
dv/unit/jobq/tb_seg.sv
