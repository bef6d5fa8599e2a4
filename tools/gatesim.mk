# Gate-level simulation of the synthesized netlist (make synth) in Poppy with
# the ASAP7 cell models, the macro models and no timing.

GATE_NETLIST ?= $(BUILD)/synth/ilc_top.v
GATE_OUT     ?= $(BUILD)/gatesim
GATE_LIMIT   ?= 1200
GATE_SEED    ?= 1
GATE_CELLS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_DESIGN   = -nospecify $(GATE_CELLS) -F rtl/macros/macros.f $(GATE_NETLIST)

# The bench is the RTL bench's list without the RTL, its probe defines and
# the monitors wired to nets inside the top, which a netlist does not keep.
# The netlist holds no package, so ilc_pkg comes first.
GATE_TB_RTL_ONLY = -f rtl/ilc.f +define+% dv/top/ilc_tb_xor_sva.sv dv/top/ilc_tb_lease.sv
GATE_TB_FILES    = rtl/common/ilc_pkg.sv $(filter-out $(GATE_TB_RTL_ONLY),$(shell cat dv/top/tb.f))

.PHONY: gatesim gatesim-netlist gatesim-reset gatesim-clean1

# The reset check runs first, since top.clean1 takes far longer.
gatesim: gatesim-reset gatesim-clean1

# The netlist must come from a finished run of make synth, which writes the
# summary last, on the RTL as it is now. A failed run leaves the netlist of
# the run before it in place.
GATE_TOP     = $(basename $(notdir $(GATE_NETLIST)))
GATE_SUMMARY = $(dir $(GATE_NETLIST))summary.txt

gatesim-netlist:
	@test -f $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST): run make synth first"; exit 1; }
	@grep -q '^top  *$(GATE_TOP)$$' $(GATE_SUMMARY) 2>/dev/null || \
	  { echo "$(GATE_NETLIST) is not from a finished run of make synth: run it again"; exit 1; }
	@newer=$$(find rtl $(SYN_FILES) -type f -newer $(GATE_NETLIST) | head -3 | xargs); \
	  [ -z "$$newer" ] || { echo "$(GATE_NETLIST) is older than $$newer: run make synth"; exit 1; }

gatesim-reset: gatesim-netlist
	mkdir -p $(GATE_OUT)
	$(SIM_CMD) $(SIM_TOP) tb_reset $(SIM_SEED) $(GATE_SEED) $(GATE_DESIGN) \
	  rtl/common/ilc_pkg.sv dv/gate/tb_reset.sv > $(GATE_OUT)/reset.log 2>&1; \
	  status=$$?; tail -5 $(GATE_OUT)/reset.log; [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(GATE_OUT)/reset.log

gatesim-clean1: gatesim-netlist
	mkdir -p $(GATE_OUT)
	timeout $(GATE_LIMIT) $(SIM_CMD) $(SIM_TOP) tb $(SIM_SEED) $(GATE_SEED) $(GATE_DESIGN) \
	  $(GATE_TB_FILES) +test=clean1 +seed=$(GATE_SEED) > $(GATE_OUT)/clean1.log 2>&1; \
	  status=$$?; tail -5 $(GATE_OUT)/clean1.log; \
	  [ $$status -ne 124 ] || echo "top.clean1 stopped after $(GATE_LIMIT) s"; \
	  [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(GATE_OUT)/clean1.log
