# Synthesis of the whole design at the slow corner with the RAM macros.

SYN_PLATFORM ?= /opt/orfs/flow/platforms/asap7
SYN_VT       ?= RVT
SYN_THREADS  ?= 4
SYN_OUT      ?= $(BUILD)/synth
SYN_TOP      ?= $(TOP)
SYN_FILES    ?= syn/ilc_syn.f
SYN_SDC      ?= syn/ilc.sdc
SYN_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYN_LIB_DIR    := $(SYN_PLATFORM)/lib/NLDM
SYN_CELL_LIBS  := $(foreach vt,$(SYN_VT), \
                    $(SYN_LIB_DIR)/asap7sc7p5t_AO_$(vt)_SS_nldm_211120.lib.gz \
                    $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_$(vt)_SS_nldm_220122.lib.gz \
                    $(SYN_LIB_DIR)/asap7sc7p5t_OA_$(vt)_SS_nldm_211120.lib.gz \
                    $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_$(vt)_SS_nldm_220123.lib \
                    $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_$(vt)_SS_nldm_211120.lib.gz)
SYN_MACROS     := fakeram_256x128 fakeram7_64x256 fakeram7_256x256 \
                  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYN_MACRO_LIBS := $(foreach macro,$(SYN_MACROS),$(SYN_LIB_DIR)/$(macro).lib)

# The run record makes a constraint that synthesis could not apply fail the
# run, where it would otherwise only warn (SDC-002).
SYNTH_CMD = mkdir -p $(SYN_OUT) && rm -f $(SYN_OUT)/summary.txt $(SYN_OUT)/run.json && \
            $(SYN_CMD) --run-record $(SYN_OUT)/run.json tools/synth.tcl $(SYN_TOP) $(SYN_FILES) $(SYN_SDC) $(SYN_OUT) \
              $(SYN_THREADS) '$(SYN_DONT_USE)' $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS) \
              > $(SYN_OUT)/synth.log 2>&1; \
            status=$$?; grep -h 'FLOW-04[0-6]' $(SYN_OUT)/synth.log | cut -c1-300 >> $(SYN_OUT)/summary.txt; \
            cat $(SYN_OUT)/summary.txt; \
            [ $$status -eq 0 ] || { tail -20 $(SYN_OUT)/synth.log; exit $$status; }

# The RAM wrappers with and without ILC_MACROS must give the same trace.
SYN_RAM_CHECK_OUT  = $(BUILD)/synth/ram_check
SYN_RAM_CHECK_SRC  = rtl/common/ilc_ram_rdmux.sv rtl/common/ilc_ram_1p.sv rtl/common/ilc_ram_1r1w.sv \
                     -F rtl/macros/macros.f dv/unit/ram/tb_ram.sv

.PHONY: synth-ram-check
synth-ram-check:
	mkdir -p $(SYN_RAM_CHECK_OUT)
	$(SIM_CMD) $(SIM_TOP) tb_ram $(SYN_RAM_CHECK_SRC) \
	  +trace=$(SYN_RAM_CHECK_OUT)/flops.txt $(SIM_SEED) $(or $(SEED),1) \
	  > $(SYN_RAM_CHECK_OUT)/flops.log 2>&1
	$(SIM_CMD) $(SIM_TOP) tb_ram +define+ILC_MACROS $(SYN_RAM_CHECK_SRC) \
	  +trace=$(SYN_RAM_CHECK_OUT)/macros.txt $(SIM_SEED) $(or $(SEED),1) \
	  > $(SYN_RAM_CHECK_OUT)/macros.log 2>&1
	cmp $(SYN_RAM_CHECK_OUT)/flops.txt $(SYN_RAM_CHECK_OUT)/macros.txt
	@echo "RAM wrappers: macros match flops"

# Paths across the ports of one unit (SYN_EDGE), with the unit kept in place
# in the whole design. Each port gets the most gates between it and the
# registers it meets, and the paths through it.
SYN_EDGE     ?= ilc_xor
SYN_EDGE_OUT  = $(BUILD)/synth_edge/$(SYN_EDGE)

.PHONY: synth-edges
synth-edges:
	SYN_KEEP=$(SYN_EDGE) $(MAKE) --no-print-directory synth SYN_OUT=$(SYN_EDGE_OUT)
	python3 tools/edge_paths.py --out $(SYN_EDGE_OUT) --module $(SYN_EDGE) --top $(SYN_TOP) \
	  --netlist $(SYN_EDGE_OUT)/$(SYN_TOP).v --skip i_clk i_rst_n \
	  $(foreach lib,$(SYN_CELL_LIBS),--lib $(lib))
	$(SYN_CMD) $(SYN_EDGE_OUT)/edge_time.tcl $(SYN_EDGE_OUT)/$(SYN_TOP).v $(SYN_SDC) \
	  $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS) > $(SYN_EDGE_OUT)/edge_time.log 2>&1
	python3 tools/edge_paths.py --out $(SYN_EDGE_OUT) --log $(SYN_EDGE_OUT)/edge_time.log \
	  | tee $(SYN_EDGE_OUT)/edges.txt
