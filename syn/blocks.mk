# BLOCKS
# Units of up to 40,000 cells after synthesis are laid out whole: the
# syndrome unit, the writer, the register block and the XOR rebuild unit
# (6,436 cells).
# One sequencer channel (42,159 cells with the rebuild's side and the lease),
# the job manager (63,920 cells), the soft lanes (48,212), the mailbox
# (49,795), the recovery controller (109,907), the buffer (123,198) and the
# pool (373,108) have no size parameter that brings them below that, so they
# are laid out as their sub-units. So is the job manager's table (41,443),
# as its entries and its lists. The Berlekamp-Massey engine (70,823 cells
# at full size) and the Chien search (110,123) are laid out at t up to 16.
# The data slot allocator (50,169 at 64 slots) is laid out at 24 slots, 3 to
# a bank with 2 of them reserved (35,245 with the reserved cap). About 21,000
# of its cells do not scale with the slots, so 48 slots with 3 reserved a
# bank still gave 45,484.
ILC_BLOCKS = ilc_synd ilc_wr ilc_csr \
             ilc_seq_die ilc_seq_eng ilc_seq_sched ilc_seq_xor ilc_seq_alloc \
             ilc_seq_lease ilc_seq_strm ilc_seq_out ilc_seq_col \
             ilc_chien_fix ilc_chien_rc \
             ilc_jobq_fetch ilc_jobq_seg ilc_jobq_tab_entry ilc_jobq_tab_list \
             ilc_jobq_evt ilc_jobq_cpl \
             ilc_soft_pick ilc_soft_lane \
             ilc_mbx_share ilc_mbx_copy ilc_mbx_apply ilc_mbx_regs \
             ilc_rcv_list ilc_rcv_rr ilc_rcv_step \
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
