-F common/common.f
-F csr/csr.f
-F jobq/jobq.f
-F seq/seq.f
-F synd/synd.f
-F buf/buf.f
-F rcv/rcv.f
-F pool/pool.f
-F wr/wr.f
top/ilc_top.sv
