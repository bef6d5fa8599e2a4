# SHARED PARITY LOGIC
flatten
cd miter
connect -port $driver$gate.u_core.synd_r D core_next
connect -port $driver$gate.meta_b_r.word1 D meta_next[128:65]
connect -port $driver$gate.meta_b_r.word0 D meta_next[64:1]
connect -port $driver$gate.meta_b_r.dbl D meta_next[0]
cd ..
opt_clean
async2sync
