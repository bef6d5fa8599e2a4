# Commands of the team's simulator, synthesis, router and equivalence tools.
# Every other make file and script takes them from these variables.

SIM_CMD      := poppy sim --stop-after-errors 20
SIM_SEED     := --seed
SIM_TOP      := --top
SIM_RANDINIT := --two-state=random:{seed} --two-state-module {module}
SIM_LINT     := poppy sim --lint-only
# Many runs of one testbench from one build, for dv/regress.py
SIM_BATCH    := python3 tools/sim_batch.py

SYN_CMD      := gatesyn
ELAB_CMD     := gatesyn lint --rules chip --no-latches
EQ_CMD       := eqcheck
PNR_EXE      := /usr/local/bin/laypnr

.PHONY: tools-check
tools-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
