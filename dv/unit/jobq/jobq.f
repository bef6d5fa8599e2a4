-F rtl/common/common.f
-F rtl/jobq/jobq.f
+incdir+dv/unit/jobq
dv/unit/jobq/tb_jobq_mem.sv
dv/unit/jobq/tb_jobq.sv
