# GOLD AND GATE
proc
setattr -mod -unset top
flatten
opt_clean
async2sync
memory
opt_clean

# MATCH AND PROVE
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 3
equiv_induct -seq 3
equiv_status -assert
