# Layout of one block on ASAP7 under the stock flow. The block, its netlist
# and its size come from the caller, the settings from blocks.mk.

export PLATFORM        = asap7
export DESIGN_NAME     ?= ilc_synd
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

ILC_SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# NETLIST AND CONSTRAINTS
export SYNTH_NETLIST_FILES ?= $(ILC_NETLIST)
export VERILOG_FILES       ?= $(ILC_NETLIST)
export SDC_FILE            = $(ILC_SYN_DIR)ilc.sdc

# MACROS
ILC_MACROS ?= fakeram_256x128 fakeram7_64x256 fakeram7_256x256 \
              fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(ILC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ILC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Macro pins are reached along M4 from outside the macro, never by a via from
# above, which lands within spacing of the macro's own power straps.
export POST_MACRO_PLACE_TCL = $(ILC_SYN_DIR)macro_pins.tcl

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SIZE
export CORE_MARGIN   = 2
export PLACE_DENSITY ?= 0.60

# Each block's size, pin and halo settings, unless the caller gives them
include $(ILC_SYN_DIR)blocks.mk

$(foreach setting,$(ILC_BLOCK_SETTINGS),$(if $(call block_setting,$(DESIGN_NAME),$(setting)),\
  $(eval export $(setting) ?= $(call block_setting,$(DESIGN_NAME),$(setting)))))

# RESET TIMING
# The reset is a false path until placement has built its buffer tree. Each
# placement step and clock tree synthesis drops that exception again, because
# the flow only carries the constraints forward from the floorplan's copy.
ILC_RESET_TCL := $(ILC_SYN_DIR)time_reset.tcl

export PRE_GLOBAL_PLACE_SKIP_IO_TCL   = $(ILC_RESET_TCL)
export PRE_IO_PLACEMENT_TCL           = $(ILC_RESET_TCL)
export PRE_GLOBAL_PLACE_TCL           = $(ILC_RESET_TCL)
export PRE_RESIZE_TCL                 = $(ILC_RESET_TCL)
export PRE_DETAIL_PLACE_TCL           = $(ILC_RESET_TCL)
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(ILC_RESET_TCL)
export PRE_CTS_TCL                    = $(ILC_RESET_TCL)
export PRE_GLOBAL_ROUTE_TCL           = $(ILC_RESET_TCL)
export PRE_DETAIL_ROUTE_TCL           = $(ILC_RESET_TCL)
export PRE_FINAL_REPORT_TCL           = $(ILC_RESET_TCL)

# REPORTS
export POST_FINAL_REPORT_TCL = $(ILC_SYN_DIR)final_summary.tcl
