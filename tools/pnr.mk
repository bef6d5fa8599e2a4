# Layout of blocks with laypnr under the stock OpenROAD flow scripts, and
# equivalence of each routed netlist with its RTL in eqcheck.

FLOW_HOME  ?= /opt/orfs/flow
PNR_OUT    ?= $(BUILD)/pnr
PNR_CORES  ?= 4
PNR_CONFIG := $(CURDIR)/syn/config.mk
PNR_LIMIT  ?= 3600
PNR_MAX_CELLS ?= 40000

# The blocks and their flow settings are kept with the constraints.
include syn/blocks.mk

PNR_BLOCKS ?= $(ILC_BLOCKS)
PNR_BLOCK  ?=

pnr_params = $(call block_params,$(1))
pnr_settings = $(strip $(foreach setting,$(ILC_BLOCK_SETTINGS),$(if $(call block_setting,$(1),$(setting)),\
                 $(setting)='$(call block_setting,$(1),$(setting))')))
pnr_results = $(PNR_OUT)/$(1)/results/asap7/$(1)/base

# GLUE BLOCKS
# A parent with GLUE_BOXES in blocks.mk is synthesized with those modules as
# black boxes, and syn/glue_cut.py cuts them out of its netlist. The layout
# takes the rest, and the equivalence check puts the boxes back into the
# routed netlist. The buffer drives a parent output from a box pin that the
# glue also reads.
PNR_GLUE_BUFFER := BUFx2_ASAP7_75t_R A Y

pnr_boxes = $(call block_boxes,$(1))
pnr_glue = $(PNR_OUT)/$(1)/glue
pnr_box_flags = $(if $(call pnr_boxes,$(1)),$(foreach box,$(call pnr_boxes,$(1)),--blackbox $(box)) --boxes-by-parameters)
pnr_cell_summary = $(if $(call pnr_boxes,$(1)),$(call pnr_glue,$(1))/summary.txt,$(PNR_OUT)/$(1)/synth/summary.txt)
pnr_netlist = $(if $(call pnr_boxes,$(1)),$(call pnr_glue,$(1))/$(1).v,$(PNR_OUT)/$(1)/synth/$(1).v)
pnr_wiring = $(PNR_OUT)/$(1)/wiring_only.txt

# pnr_ref(BLOCK, REFERENCE FOLDER, LOG FOLDER): the RTL reference, with the
# block's boxes
pnr_ref = $(SYN_CMD) ref --top $(1) $(foreach lib,$(PNR_EQ_LIBS),--lib $(lib)) \
  $(foreach param,$(call pnr_params,$(1)),-G $(param)) $(call pnr_box_flags,$(1)) \
  --ignore-assertions -f $(SYN_FILES) -o $(2)/ref.v --findings $(3)/findings.txt > $(3)/ref.log 2>&1 \
  || { tail -5 $(3)/ref.log; exit 1; }

pnr_cut = $(call pnr_ref,$(1),$(call pnr_glue,$(1)),$(call pnr_glue,$(1))) && \
  python3 syn/glue_cut.py cut --netlist $(PNR_OUT)/$(1)/synth/$(1).v --top $(1) \
    --boxes $(call pnr_glue,$(1))/ref.v.boxes --box $(call pnr_boxes,$(1)) --lib $(PNR_EQ_LIBS) \
    --buffer $(PNR_GLUE_BUFFER) --out $(call pnr_glue,$(1))/$(1).v --record $(call pnr_glue,$(1))/record.json \
    --map $(call pnr_glue,$(1))/ports.txt --summary $(call pnr_glue,$(1))/summary.txt

PNR_RUN_BLOCKS := $(or $(PNR_BLOCK),$(PNR_BLOCKS))

# Blocks laid out at once, each on PNR_CORES cores
PNR_JOBS ?= 1

# A run of every block ends with the gate-level checks of make synth's
# netlist, and a run of one block leaves them out.
PNR_GATE := $(if $(PNR_BLOCK),,yes)

.PHONY: pnr pnr-eq pnr-report

# A block that misses does not stop the others. The table comes last, then
# the gate-level checks. Any miss fails the run.
pnr:
	$(if $(PNR_GATE),@$(MAKE) --no-print-directory gatesim-netlist)
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(if $(filter-out 1,$(PNR_JOBS)),--output-sync=target) \
	  $(addprefix pnr-run-,$(PNR_RUN_BLOCKS)) || status=1; \
	python3 syn/pnr_report.py --build $(PNR_OUT) --status $(PNR_RUN_BLOCKS) || status=1; \
	$(if $(PNR_GATE),$(MAKE) --no-print-directory -k gatesim || { echo "gate-level checks failed"; status=1; };,\
	  echo "gate-level checks not run (one block)";) \
	[ $$status -eq 0 ] || { echo "layout requirements missed"; exit 1; }

# LAYOUT, CHECKS AND EQUIVALENCE OF ONE BLOCK
# The results are recorded for the table. -S and -j1 keep the flow's own make
# from taking over the outer run's options. A dry run (make -n) records
# nothing, although make runs these lines to show the inner commands.
pnr_dry_run = $(findstring n,$(firstword -$(MAKEFLAGS)))
pnr_record  = $(if $(pnr_dry_run),true,echo $(1) > $(2))

pnr-run-%:
	@mkdir -p $(PNR_OUT)/$* && rm -f $(PNR_OUT)/$*/layout.status $(PNR_OUT)/$*/eq.status
	@layout=fail; equivalence=fail; \
	$(MAKE) --no-print-directory -S -j1 pnr-$* && layout=pass; \
	if [ -f $(call pnr_results,$*)/6_final.v ] || [ -f $(call pnr_wiring,$*) ]; then \
	  $(MAKE) --no-print-directory -S -j1 pnr-eq-$* && equivalence=pass; \
	  $(call pnr_record,$$equivalence,$(PNR_OUT)/$*/eq.status); \
	else \
	  echo "$*: no routed netlist, equivalence not run"; \
	fi; \
	$(call pnr_record,$$layout,$(PNR_OUT)/$*/layout.status); \
	[ $$layout = pass ] && [ $$equivalence = pass ]

pnr-eq:
	@failed=""; \
	for block in $(PNR_RUN_BLOCKS); do \
	  rm -f $(PNR_OUT)/$$block/eq.status; \
	  if $(MAKE) --no-print-directory pnr-eq-$$block; then result=pass; else result=fail; failed="$$failed $$block"; fi; \
	  [ ! -d $(PNR_OUT)/$$block ] || $(call pnr_record,$$result,$(PNR_OUT)/$$block/eq.status); \
	done; \
	[ -z "$$failed" ] || { echo "equivalence not proved:$$failed"; exit 1; }

pnr-report:
	python3 syn/pnr_report.py --build $(PNR_OUT) --status $(PNR_RUN_BLOCKS)

# SYNTHESIS, THEN LAYOUT
# The netlist and constraints are put in place as the flow's synthesis
# results, and -o keeps the flow from running its own synthesis over them.
pnr-%:
	rm -rf $(PNR_OUT)/$* && mkdir -p $(PNR_OUT)/$*/eq/in $(call pnr_glue,$*) $(call pnr_results,$*)
	echo "$(or $(call pnr_params,$*),$(if $(call pnr_boxes,$*),glue,full))" > $(PNR_OUT)/$*/size.txt
	SYN_STAGES=$(abspath $(PNR_OUT)/$*/eq/in/stages) SYN_PARAMS='$(call pnr_params,$*)' \
	  SYN_BOXES='$(call pnr_boxes,$*)' \
	  $(MAKE) --no-print-directory synth SYN_TOP=$* SYN_OUT=$(PNR_OUT)/$*/synth
	$(if $(call pnr_boxes,$*),$(call pnr_cut,$*))
	@cells=$$(awk '$$1 == "cells" { print $$2 }' $(call pnr_cell_summary,$*)); \
	  [ -n "$$cells" ] || { echo "$*: no cell count in $(call pnr_cell_summary,$*)"; exit 1; }; \
	  [ $$cells -le $(PNR_MAX_CELLS) ] || { echo "$*: $$cells cells, over $(PNR_MAX_CELLS): lay out its sub-units"; exit 1; }; \
	  if [ $$cells -eq 0 ]; then \
	    [ -n "$(call pnr_boxes,$*)" ] || { echo "$*: no cells"; exit 1; }; \
	    echo "wiring only" > $(call pnr_wiring,$*); \
	  fi
	cp $(call pnr_netlist,$*) $(call pnr_results,$*)/1_2_yosys.v
	cp syn/ilc.sdc $(call pnr_results,$*)/1_2_yosys.sdc
	@if [ -f $(call pnr_wiring,$*) ]; then echo "$*: wiring only, no cell to lay out"; else \
	timeout $(PNR_LIMIT) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  -o $(abspath $(call pnr_results,$*))/1_2_yosys.v \
	  -o $(abspath $(call pnr_results,$*))/1_2_yosys.sdc \
	  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(abspath $(PNR_OUT)/$*) \
	  DESIGN_NAME=$* ILC_NETLIST=$(abspath $(call pnr_results,$*))/1_2_yosys.v \
	  $(call pnr_settings,$*) \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) finish \
	  > $(PNR_OUT)/$*/flow.log 2>&1 || { tail -30 $(PNR_OUT)/$*/flow.log; exit 1; }; fi
	python3 syn/pnr_report.py --build $(PNR_OUT) $*

# EQUIVALENCE
# eqcheck refuses inputs in its working folder, so they sit in eq/in.
PNR_EQ_LIBS = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)

# A glue block's routed netlist gets its boxes back first, and a wiring-only
# parent is checked on its cut netlist.
pnr-eq-%:
	cd $(PNR_OUT)/$*/eq && rm -f in/ref.v in/ref.v.boxes in/net.v findings.txt
	$(call pnr_ref,$*,$(PNR_OUT)/$*/eq/in,$(PNR_OUT)/$*/eq)
	$(if $(call pnr_boxes,$*),python3 syn/glue_cut.py join --record $(call pnr_glue,$*)/record.json \
	  --netlist $$([ -f $(call pnr_wiring,$*) ] && echo $(call pnr_glue,$*)/$*.v || echo $(call pnr_results,$*)/6_final.v) \
	  --out $(PNR_OUT)/$*/eq/in/net.v,cp $(call pnr_results,$*)/6_final.v $(PNR_OUT)/$*/eq/in/net.v)
	python3 tools/eq_job.py --top $* --out $(PNR_OUT)/$*/eq/job.yaml \
	  --findings $(PNR_OUT)/$*/eq/findings.txt $(PNR_EQ_LIBS)
	cd $(PNR_OUT)/$*/eq && $(EQ_CMD) --config job.yaml > eq.log 2>&1; \
	  status=$$?; tail -5 eq.log; echo "$*: equivalence exit $$status"; exit $$status
