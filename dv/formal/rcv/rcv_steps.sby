[tasks]
rank
step
reach

[options]
rank: mode prove
rank: depth 12
step: mode prove
step: depth 11
reach: mode cover
reach: depth 14

[engines]
smtbmc yices

[script]
rank: read_slang -D ILC_FORMAL_SMALL -D ILC_FORMAL_FEW_SLOTS -D FORMAL -D ILC_RCV_PROVE_RANK -D ILC_RCV_INV -D ILC_RCV_ONE_SECTOR -D ILC_RCV_K=1 -D ILC_RCV_BOUND=400 -D ILC_RCV_SEND_BOUND=64 -D ILC_RCV_STEP_BOUND=162 -D ILC_RCV_PLACE=9 ilc_pkg.sv ilc_fifo.sv ilc_rcv_pkg.sv ilc_rcv_list.sv ilc_rcv_rr.sv ilc_rcv_step.sv ilc_rcv_pick.sv ilc_rcv_slot.sv ilc_rcv.sv ilc_rcv_env.sv ilc_rcv_ends.sv ilc_rcv_reach.sv ilc_rcv_steps.sv ilc_rcv_inv.sv ilc_rcv_formal.sv --top ilc_rcv_formal
step: read_slang -D ILC_FORMAL_SMALL -D ILC_FORMAL_FEW_SLOTS -D FORMAL -D ILC_RCV_PROVE_STEP -D ILC_RCV_INV -D ILC_RCV_ONE_SECTOR -D ILC_RCV_K=1 -D ILC_RCV_BOUND=400 -D ILC_RCV_SEND_BOUND=64 -D ILC_RCV_STEP_BOUND=162 -D ILC_RCV_PLACE=9 ilc_pkg.sv ilc_fifo.sv ilc_rcv_pkg.sv ilc_rcv_list.sv ilc_rcv_rr.sv ilc_rcv_step.sv ilc_rcv_pick.sv ilc_rcv_slot.sv ilc_rcv.sv ilc_rcv_env.sv ilc_rcv_ends.sv ilc_rcv_reach.sv ilc_rcv_steps.sv ilc_rcv_inv.sv ilc_rcv_formal.sv --top ilc_rcv_formal
reach: read_slang -D ILC_FORMAL_SMALL -D ILC_FORMAL_FEW_SLOTS -D FORMAL -D ILC_RCV_COVER_STEPS -D ILC_RCV_ONE_SECTOR -D ILC_RCV_K=1 -D ILC_RCV_BOUND=400 -D ILC_RCV_SEND_BOUND=64 -D ILC_RCV_STEP_BOUND=162 -D ILC_RCV_PLACE=9 ilc_pkg.sv ilc_fifo.sv ilc_rcv_pkg.sv ilc_rcv_list.sv ilc_rcv_rr.sv ilc_rcv_step.sv ilc_rcv_pick.sv ilc_rcv_slot.sv ilc_rcv.sv ilc_rcv_env.sv ilc_rcv_ends.sv ilc_rcv_reach.sv ilc_rcv_steps.sv ilc_rcv_inv.sv ilc_rcv_formal.sv --top ilc_rcv_formal
prep -top ilc_rcv_formal

[files]
../../../rtl/common/ilc_pkg.sv
../../../rtl/common/ilc_fifo.sv
../../../rtl/rcv/ilc_rcv_pkg.sv
../../../rtl/rcv/ilc_rcv_list.sv
../../../rtl/rcv/ilc_rcv_rr.sv
../../../rtl/rcv/ilc_rcv_step.sv
../../../rtl/rcv/ilc_rcv_pick.sv
../../../rtl/rcv/ilc_rcv_slot.sv
../../../rtl/rcv/ilc_rcv.sv
ilc_rcv_env.sv
ilc_rcv_ends.sv
ilc_rcv_reach.sv
ilc_rcv_steps.sv
ilc_rcv_inv.sv
ilc_rcv_formal.sv
