# Layout of blocks with laypnr under the stock OpenROAD flow scripts, and
# equivalence of each routed netlist with its RTL in eqcheck.

FLOW_HOME  ?= /opt/orfs/flow
PNR_OUT    ?= $(BUILD)/pnr
PNR_CORES  ?= 4
PNR_CONFIG := $(CURDIR)/syn/config.mk
PNR_LIMIT  ?= 3600
PNR_MAX_CELLS ?= 40000

# BLOCKS
# Units of up to 40,000 cells after synthesis are laid out whole: the
# syndrome unit, one sequencer channel, the writer and the register block.
# The job manager (63,920 cells), the soft lanes (48,212), the mailbox
# (49,795), the recovery controller (109,907), the buffer (123,198) and the
# pool (373,108) have no size parameter that brings them below that, so they
# are laid out as their sub-units. The Berlekamp-Massey engine (70,823 cells
# at full size) and the Chien search (110,123) are laid out at t up to 16.
# The data slot allocator (52,701) is laid out at 64 slots, 8 to a bank
# (36,916).
PNR_BLOCKS ?= ilc_synd ilc_seq ilc_wr ilc_csr \
              ilc_chien_fix ilc_chien_rc \
              ilc_jobq_fetch ilc_jobq_seg ilc_jobq_tab ilc_jobq_evt ilc_jobq_cpl \
              ilc_soft_pick ilc_soft_lane \
              ilc_mbx_share ilc_mbx_copy ilc_mbx_apply ilc_mbx_regs \
              ilc_rcv_list ilc_rcv_rr ilc_rcv_step \
              ilc_buf_alloc ilc_buf_fill ilc_buf_banks ilc_buf_stores \
              ilc_buf_soft_alloc ilc_buf_soft \
              ilc_chase ilc_bm ilc_chien
PNR_BLOCK  ?=

# Core utilization in percent, lower where macros take the core
PNR_UTIL_DEFAULT ?= 40
PNR_UTIL_ilc_buf_banks  ?= 30
PNR_UTIL_ilc_buf_stores ?= 25
PNR_UTIL_ilc_buf_soft   ?= 25
PNR_UTIL_ilc_mbx_regs   ?= 25
PNR_UTIL_ilc_csr        ?= 30
PNR_UTIL_ilc_wr         ?= 30
PNR_UTIL_ilc_jobq_tab   ?= 30
PNR_UTIL_ilc_jobq_evt   ?= 30
PNR_UTIL_ilc_jobq_cpl   ?= 30
PNR_UTIL_ilc_chien      ?= 30

# Pin-bound blocks, sized for every port on its own track. Chase has 10,477
# pins, which at 20% fit its edge only with M6 and M7 added.
PNR_UTIL_ilc_mbx_share  ?= 20
PNR_UTIL_ilc_rcv_rr     ?= 5
PNR_UTIL_ilc_chase      ?= 20

# Blocks whose register-file macros need the room of a wider pin-side halo
PNR_UTIL_ilc_jobq_seg   ?= 20

# Pin spacing in tracks
PNR_PINS_DEFAULT  ?= 1

# Pin layers, 4 to add M6 and M7 to M4 and M5, and the core's height over
# its width
PNR_LAYERS_DEFAULT ?= 2
PNR_LAYERS_ilc_chase ?= 4
PNR_ASPECT_DEFAULT ?= 1

# Size parameters of a block laid out at a reduced size, as NAME=VALUE words.
# Synthesis and the equivalence reference take the same values.
PNR_PARAMS_ilc_bm    ?= TMAX=16
PNR_PARAMS_ilc_chien ?= TMAX=16
PNR_PARAMS_ilc_buf_alloc ?= SLOTS=64
pnr_params = $(PNR_PARAMS_$(1))

# Macro halo in um. The placer puts the x value on the pin side alone. Blocks
# with many register files keep 10 um there for the M4 stubs of their pins.
# The job manager's segment walk left about 2,900 faults at 30% with 2 um
# and vias allowed over the pin columns, 639 at 30% with 10 um and the vias
# blocked, and none at 20%.
PNR_HALO_DEFAULT ?= 2 2
PNR_HALO_ilc_mbx_regs ?= 10 2
PNR_HALO_ilc_chase ?= 10 2
PNR_HALO_ilc_jobq_seg ?= 10 2

pnr_halo = $(or $(PNR_HALO_$(1)),$(PNR_HALO_DEFAULT))
pnr_layers = $(or $(PNR_LAYERS_$(1)),$(PNR_LAYERS_DEFAULT))
pnr_aspect = $(or $(PNR_ASPECT_$(1)),$(PNR_ASPECT_DEFAULT))
pnr_util = $(or $(PNR_UTIL_$(1)),$(PNR_UTIL_DEFAULT))
pnr_pins = $(or $(PNR_PINS_$(1)),$(PNR_PINS_DEFAULT))
pnr_results = $(PNR_OUT)/$(1)/results/asap7/$(1)/base

PNR_RUN_BLOCKS := $(or $(PNR_BLOCK),$(PNR_BLOCKS))

.PHONY: pnr pnr-eq pnr-report

# A block that misses does not stop the others. The table comes last.
pnr:
	@failed=""; \
	for block in $(PNR_RUN_BLOCKS); do \
	  $(MAKE) --no-print-directory pnr-$$block || failed="$$failed $$block"; \
	done; \
	python3 syn/pnr_report.py --build $(PNR_OUT) --allow-missing $(PNR_RUN_BLOCKS); \
	[ -z "$$failed" ] || { echo "layout failed or not met:$$failed"; exit 1; }

pnr-eq:
	@failed=""; \
	for block in $(PNR_RUN_BLOCKS); do \
	  $(MAKE) --no-print-directory pnr-eq-$$block || failed="$$failed $$block"; \
	done; \
	[ -z "$$failed" ] || { echo "equivalence not proved:$$failed"; exit 1; }

pnr-report:
	python3 syn/pnr_report.py --build $(PNR_OUT) $(PNR_RUN_BLOCKS)

# SYNTHESIS, THEN LAYOUT
# The netlist and constraints are put in place as the flow's synthesis
# results, and -o keeps the flow from running its own synthesis over them.
pnr-%:
	rm -rf $(PNR_OUT)/$* && mkdir -p $(PNR_OUT)/$*/eq/in $(call pnr_results,$*)
	echo "$(or $(call pnr_params,$*),full)" > $(PNR_OUT)/$*/size.txt
	SYN_STAGES=$(abspath $(PNR_OUT)/$*/eq/in/stages) SYN_PARAMS='$(call pnr_params,$*)' \
	  $(MAKE) --no-print-directory synth SYN_TOP=$* SYN_OUT=$(PNR_OUT)/$*/synth
	@cells=$$(awk '$$1 == "cells" { print $$2 }' $(PNR_OUT)/$*/synth/summary.txt); \
	  [ -n "$$cells" ] || { echo "$*: no cell count in the synthesis summary"; exit 1; }; \
	  [ $$cells -le $(PNR_MAX_CELLS) ] || { echo "$*: $$cells cells, over $(PNR_MAX_CELLS): lay out its sub-units"; exit 1; }
	cp $(PNR_OUT)/$*/synth/$*.v $(call pnr_results,$*)/1_2_yosys.v
	cp syn/ilc.sdc $(call pnr_results,$*)/1_2_yosys.sdc
	timeout $(PNR_LIMIT) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  -o $(abspath $(call pnr_results,$*))/1_2_yosys.v \
	  -o $(abspath $(call pnr_results,$*))/1_2_yosys.sdc \
	  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(abspath $(PNR_OUT)/$*) \
	  DESIGN_NAME=$* ILC_NETLIST=$(abspath $(call pnr_results,$*))/1_2_yosys.v \
	  CORE_UTILIZATION=$(call pnr_util,$*) \
	  ILC_PIN_TRACKS=$(call pnr_pins,$*) \
	  ILC_PIN_LAYERS=$(call pnr_layers,$*) \
	  CORE_ASPECT_RATIO=$(call pnr_aspect,$*) \
	  MACRO_PLACE_HALO="$(call pnr_halo,$*)" \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) finish \
	  > $(PNR_OUT)/$*/flow.log 2>&1 || { tail -30 $(PNR_OUT)/$*/flow.log; exit 1; }
	python3 syn/pnr_report.py --build $(PNR_OUT) $*

# EQUIVALENCE
# eqcheck refuses inputs in its working folder, so they sit in eq/in.
PNR_EQ_LIBS = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)

pnr-eq-%:
	cd $(PNR_OUT)/$*/eq && rm -f in/ref.v in/ref.v.boxes in/net.v
	$(SYN_CMD) ref --top $* $(foreach lib,$(PNR_EQ_LIBS),--lib $(lib)) \
	  $(foreach param,$(call pnr_params,$*),-G $(param)) \
	  --ignore-assertions -f $(SYN_FILES) -o $(PNR_OUT)/$*/eq/in/ref.v \
	  --findings $(PNR_OUT)/$*/eq/findings.txt > $(PNR_OUT)/$*/eq/ref.log 2>&1
	cp $(call pnr_results,$*)/6_final.v $(PNR_OUT)/$*/eq/in/net.v
	python3 tools/eq_job.py --top $* --out $(PNR_OUT)/$*/eq/job.yaml \
	  --findings $(PNR_OUT)/$*/eq/findings.txt $(PNR_EQ_LIBS)
	cd $(PNR_OUT)/$*/eq && $(EQ_CMD) --config job.yaml > eq.log 2>&1; \
	  status=$$?; tail -5 eq.log; echo "$*: equivalence exit $$status"; exit $$status
