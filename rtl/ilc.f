-F rtl/common/common.f
-F rtl/csr/csr.f
-F rtl/jobq/jobq.f
-F rtl/seq/seq.f
-F rtl/synd/synd.f
-F rtl/soft/soft.f
-F rtl/buf/buf.f
-F rtl/rcv/rcv.f
-F rtl/pool/pool.f
-F rtl/chase/chase.f
-F rtl/mbx/mbx.f
-F rtl/wr/wr.f
-F rtl/xor/xor.f
rtl/top/ilc_top.sv
