# BLOCKS
# Units of up to 40,000 cells after synthesis are laid out whole: the
# syndrome unit, the writer, the register block and the XOR rebuild unit
# (6,436 cells).
# One sequencer channel (42,159 cells with the rebuild's side and the lease),
# the job manager (63,920 cells), the soft lanes (48,212), the mailbox
# (49,795), the recovery controller (109,907), the buffer (123,198) and the
# pool (373,108) have no size parameter that brings them below that, so they
# are laid out as their sub-units. The pool's are its grant, share, result,
# apply and rebuild units, the Chien correction and recompute stages and its
# engines. So is the job manager's table (41,443), as its entries and its
# lists. The Berlekamp-Massey engine (70,823 cells at full size) and the
# Chien search (110,123) are laid out at t up to 16.
# The data slot allocator (50,169 at 64 slots) is laid out at 24 slots, 3 to
# a bank with 2 of them reserved (35,245 with the reserved cap). About 21,000
# of its cells do not scale with the slots, so 48 slots with 3 reserved a
# bank still gave 45,484.
ILC_BLOCKS = ilc_synd ilc_wr ilc_csr \
             ilc_seq_die ilc_seq_eng ilc_seq_sched ilc_seq_xor ilc_seq_alloc \
             ilc_seq_lease ilc_seq_strm ilc_seq_out ilc_seq_col \
             ilc_chien_fix ilc_chien_rc \
             ilc_pool_apply ilc_pool_grant ilc_pool_res ilc_pool_share ilc_pool_xor \
             ilc_jobq_fetch ilc_jobq_seg ilc_jobq_tab_entry ilc_jobq_tab_list \
             ilc_jobq_evt ilc_jobq_cpl \
             ilc_soft_pick ilc_soft_lane \
             ilc_mbx_share ilc_mbx_copy ilc_mbx_apply ilc_mbx_regs ilc_mbx_id ilc_mbx_loc \
             ilc_rcv_list ilc_rcv_rr ilc_rcv_step ilc_rcv_pick ilc_rcv_slot \
             ilc_buf_alloc ilc_buf_fill ilc_buf_banks ilc_buf_stores \
             ilc_buf_soft_alloc ilc_buf_soft \
             ilc_chase ilc_bm ilc_chien ilc_xor

# SETTINGS
# A block takes the default of a flow variable unless it sets its own as
# BLOCK.VARIABLE. IO_PLACER_H and IO_PLACER_V are left to the platform (M4
# and M5) where no block sets them.
ILC_BLOCK_SETTINGS = CORE_UTILIZATION CORE_ASPECT_RATIO MACRO_PLACE_HALO \
                     PLACE_PINS_ARGS IO_PLACER_H IO_PLACER_V VERILOG_TOP_PARAMS

default.CORE_UTILIZATION  = 40
default.CORE_ASPECT_RATIO = 1
default.MACRO_PLACE_HALO  = 2 2

# Blocks with wide buses have more pins than every second track holds, so
# pins take every track.
default.PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Core utilization in percent, lower where macros take the core
ilc_buf_banks.CORE_UTILIZATION  = 30
ilc_buf_stores.CORE_UTILIZATION = 25
ilc_buf_soft.CORE_UTILIZATION   = 25
ilc_mbx_regs.CORE_UTILIZATION   = 25
ilc_csr.CORE_UTILIZATION        = 30
ilc_wr.CORE_UTILIZATION         = 30
ilc_jobq_tab_list.CORE_UTILIZATION = 30
ilc_jobq_evt.CORE_UTILIZATION   = 30
ilc_jobq_cpl.CORE_UTILIZATION   = 30
ilc_chien.CORE_UTILIZATION      = 30

# Pin-bound blocks, sized for every port on its own track. Chase has 10,477
# pins, which at 20% fit its edge only with M6 and M7 added. The sequencer's
# scheduler has 2,300 pins against 1,379 cells, too many for its edge at 30%.
ilc_mbx_share.CORE_UTILIZATION = 20
ilc_rcv_rr.CORE_UTILIZATION    = 5
ilc_seq_sched.CORE_UTILIZATION = 20
ilc_chase.CORE_UTILIZATION     = 20
ilc_chase.IO_PLACER_H          = M4 M6
ilc_chase.IO_PLACER_V          = M5 M7

# The XOR rebuild reads the context of every slot, 7,493 pins against 6,436
# cells, so it takes Chase's pin layers.
ilc_xor.CORE_UTILIZATION = 20
ilc_xor.IO_PLACER_H      = M4 M6
ilc_xor.IO_PLACER_V      = M5 M7

# The pool's grant, share and apply units, the recovery controller's pick and
# slot units and the mailbox's identity unit read the same slot context,
# 7,006 to 10,189 pins against 1,197 to 14,488 cells. They take Chase's pin
# layers too, at the utilization that leaves about a third of the edge tracks
# free.
ilc_pool_grant.CORE_UTILIZATION = 3
ilc_pool_grant.IO_PLACER_H      = M4 M6
ilc_pool_grant.IO_PLACER_V      = M5 M7
ilc_pool_share.CORE_UTILIZATION = 3
ilc_pool_share.IO_PLACER_H      = M4 M6
ilc_pool_share.IO_PLACER_V      = M5 M7
ilc_pool_apply.CORE_UTILIZATION = 6
ilc_pool_apply.IO_PLACER_H      = M4 M6
ilc_pool_apply.IO_PLACER_V      = M5 M7
ilc_rcv_pick.CORE_UTILIZATION   = 5
ilc_rcv_pick.IO_PLACER_H        = M4 M6
ilc_rcv_pick.IO_PLACER_V        = M5 M7
ilc_rcv_slot.CORE_UTILIZATION   = 15
ilc_rcv_slot.IO_PLACER_H        = M4 M6
ilc_rcv_slot.IO_PLACER_V        = M5 M7
ilc_mbx_id.CORE_UTILIZATION     = 20
ilc_mbx_id.IO_PLACER_H          = M4 M6
ilc_mbx_id.IO_PLACER_V          = M5 M7

# Macro halo in um. The placer puts the x value on the pin side alone, and
# blocks with many register files keep 10 um there for the M4 stubs of their
# pins. The job manager's segment walk left about 2,900 faults at 30% with
# 2 um and vias allowed over the pin columns, 639 at 30% with 10 um and the
# vias blocked, and none at 20%.
ilc_mbx_regs.MACRO_PLACE_HALO = 10 2
ilc_chase.MACRO_PLACE_HALO    = 10 2
ilc_jobq_seg.MACRO_PLACE_HALO = 10 2
ilc_jobq_seg.CORE_UTILIZATION = 20

# Size parameters of a block laid out at a reduced size. Synthesis and the
# equivalence reference take the same values.
ilc_bm.VERILOG_TOP_PARAMS        = TMAX 16
ilc_chien.VERILOG_TOP_PARAMS     = TMAX 16
ilc_buf_alloc.VERILOG_TOP_PARAMS = SLOTS 24 RSV_BANK 2

# block_setting(BLOCK, VARIABLE) gives the block's value or the default.
block_setting = $(or $($(1).$(2)),$(default.$(2)))

# block_params(BLOCK) gives the size parameters as NAME=VALUE words.
block_param_pairs = $(if $(1),$(word 1,$(1))=$(word 2,$(1)) $(call block_param_pairs,$(wordlist 3,$(words $(1)),$(1))))
block_params = $(strip $(call block_param_pairs,$(call block_setting,$(1),VERILOG_TOP_PARAMS)))

# GLUE BLOCKS
# The units laid out as their sub-units keep logic of their own between
# those sub-units (multiplexers, registers, FIFOs and arbiters written in the
# parent). Each such parent is also a block, named after the parent module,
# in which every sub-unit laid out as a block of its own is cut out as a black
# box. The mailbox's ID and location units, the recovery controller's pick
# and slot units and the pool's arbiter parts are boxes too, as they are laid
# out as blocks of their own. The job table is one box inside the job manager,
# and a glue block of its own around its entry and list units, which it only
# wires together.
#
# BLOCK.GLUE_BOXES is this project's own list, read by the layout make file
# and never passed to the flow, so it stays out of ILC_BLOCK_SETTINGS.
ILC_GLUE_BLOCKS = ilc_seq ilc_jobq ilc_jobq_tab ilc_soft ilc_mbx ilc_rcv ilc_buf ilc_pool ilc_top
ILC_BLOCKS += $(ILC_GLUE_BLOCKS)

ilc_seq.GLUE_BOXES  = ilc_seq_die ilc_seq_eng ilc_seq_sched ilc_seq_xor ilc_seq_alloc \
                      ilc_seq_lease ilc_seq_strm ilc_seq_out ilc_seq_col
ilc_jobq.GLUE_BOXES = ilc_jobq_fetch ilc_jobq_seg ilc_jobq_tab ilc_jobq_evt ilc_jobq_cpl
ilc_jobq_tab.GLUE_BOXES = ilc_jobq_tab_entry ilc_jobq_tab_list
ilc_soft.GLUE_BOXES = ilc_soft_lane
ilc_mbx.GLUE_BOXES  = ilc_mbx_regs ilc_mbx_copy ilc_mbx_apply ilc_mbx_id ilc_mbx_loc
ilc_rcv.GLUE_BOXES  = ilc_rcv_list ilc_rcv_rr ilc_rcv_step ilc_rcv_pick ilc_rcv_slot
ilc_buf.GLUE_BOXES  = ilc_buf_alloc ilc_buf_fill ilc_buf_banks ilc_buf_stores \
                      ilc_buf_soft_alloc ilc_buf_soft
ilc_pool.GLUE_BOXES = ilc_bm ilc_chien ilc_pool_apply ilc_pool_grant ilc_pool_res \
                      ilc_pool_share ilc_pool_xor
ilc_top.GLUE_BOXES  = ilc_seq ilc_synd ilc_wr ilc_csr ilc_jobq ilc_soft ilc_mbx ilc_mbx_share \
                      ilc_rcv ilc_buf ilc_pool ilc_chase ilc_xor

# Glue blocks carry the wide buses between their sub-units, so most are
# pin-bound. Their core is sized to give every port its own track on about
# two thirds of the tracks of the pin layers. The recovery controller's glue
# has about 19,000 pins and the pool's about 12,500, so both take M6 and M7
# as well. The buffer and the top hold a few gates and get a core of about
# 8 um, which still takes a few power straps.
#
# The recovery controller's glue times paths from one sub-unit's outputs to
# another's inputs (u_slot and u_pick into u_pick and u_step) across the
# core. At 6% they missed by 60.4 ps at the slow corner, at 10% by 12.0 ps
# with 2 faults among the M6 pins, and at 8% they met.
ilc_seq.CORE_UTILIZATION  = 10
ilc_jobq.CORE_UTILIZATION = 15
ilc_rcv.CORE_UTILIZATION  = 8
ilc_rcv.IO_PLACER_H       = M4 M6
ilc_rcv.IO_PLACER_V       = M5 M7
ilc_pool.CORE_UTILIZATION = 5
ilc_pool.IO_PLACER_H      = M4 M6
ilc_pool.IO_PLACER_V      = M5 M7
ilc_buf.CORE_UTILIZATION  = 2
ilc_top.CORE_UTILIZATION  = 2

# block_boxes(BLOCK) gives the modules cut out of a glue block.
block_boxes = $(strip $($(1).GLUE_BOXES))
