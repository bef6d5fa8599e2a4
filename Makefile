# Ilchester-ECC build and test entry points.

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gatesim.mk

TOP      ?= ilc_top
RTL_F    := rtl/ilc.f
BUILD    ?= build
FILTER   ?=
JOBS     ?= $(shell nproc)

export SIM_CMD SIM_SEED SIM_TOP SIM_RANDINIT

.PHONY: all ci lint lint-verilator lint-slang elab test test-unit test-top model-check mutants clean

all: lint elab test

# The test command of the README and of continuous integration.
ci: lint elab test model-check mutants

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall rtl/lint/waivers.vlt -f $(RTL_F) --top-module $(TOP)

# Casts that pin the width of a wrapping difference are kept for the reader,
# although the operands already have that width.
lint-slang:
	slang --quiet -Wextra -Wno-useless-cast -Werror -f $(RTL_F) --top $(TOP)

elab:
	$(ELAB_CMD) --top $(TOP) -f $(RTL_F)

test:
	python3 dv/regress.py --jobs $(JOBS) --build $(BUILD)/regress $(if $(FILTER),--filter '$(FILTER)')

test-unit:
	python3 dv/regress.py --jobs $(JOBS) --build $(BUILD)/regress --filter '^unit\.$(FILTER)'

test-top:
	python3 dv/regress.py --jobs $(JOBS) --build $(BUILD)/regress --filter '^top\.$(FILTER)'

MODEL_C := dv/model/ilc_model.c dv/model/ilc_nand_model.c dv/model/ilc_sb.c

model-check:
	mkdir -p $(BUILD)/model
	cc -O2 -DILC_NO_DPI -o $(BUILD)/model/selftest dv/model/selftest.c $(MODEL_C)
	$(BUILD)/model/selftest
	python3 dv/model/check_galois.py --build $(BUILD)/model --jobs $(JOBS)

mutants:
	python3 dv/mutants/run.py --build $(BUILD)/mutants

.PHONY: synth
synth:
	$(SYNTH_CMD)

# RAM wrappers on flops and on the macro models, each checked against a word model
.PHONY: ram-check
ram-check:
	python3 dv/regress.py --jobs $(JOBS) --build $(BUILD)/regress --filter '^unit\.ram\.'

clean:
	rm -rf $(BUILD)
