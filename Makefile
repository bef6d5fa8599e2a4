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
COVERAGE ?=
COV_DIR  := $(BUILD)/coverage
COVER_MISSES ?= dv/top/cover_misses.txt

# With COVERAGE set, the first-seed Verilator runs of make test write
# coverage data.
COV_OPT   = $(if $(COVERAGE),--coverage $(COV_DIR)/dat)

# make test runs the first seed of every test on every machine, and make
# test-full adds the further seeds.
SEEDS    ?= first
SEED_OPT  = --seeds $(SEEDS)

# INIT_OFFSET=N moves Verilator's random start state by N from the run's
# seed, with the test's own seed unchanged.
INIT_OFFSET ?=

export SIM_CMD SIM_SEED SIM_TOP SIM_RANDINIT SIM_BATCH SIM_LINT

.PHONY: all ci ci-build ci-test ci-mutants lint lint-verilator lint-slang elab test test-full test-list known-check test-unit test-top coverage formal model-check model-check-vectors model-vectors mutants planted clean

all: lint elab test

# The test command of the README and of continuous integration. The tests
# run once, with coverage, and the coverage step only reports. Coverage is
# merged over the first-seed runs, so its figures do not depend on the
# cores. The parts run side by side and each to its end, and any failure
# fails the run. Each part's output is printed whole when it ends.
CI_PARTS := lint elab ci-test formal model-check-vectors ci-mutants planted

# The top-level Verilator build comes first and alone, on every core, because
# on a small machine the parts beside it would stretch it and every
# top-level Verilator run waits for it. A failed build is reported again by
# ci-test.
ci:
	status=0; \
	$(MAKE) --no-print-directory COVERAGE=1 ci-build || status=1; \
	$(MAKE) --no-print-directory -k -j --output-sync=target COVERAGE=1 $(CI_PARTS) || status=1; \
	exit $$status

ci-build:
	python3 dv/regress.py --build-only --sims v --filter '^top\.' --jobs $(JOBS) --build $(BUILD)/regress $(COV_OPT)

ci-test:
	status=0; \
	$(MAKE) --no-print-directory test || status=1; \
	$(MAKE) --no-print-directory coverage || status=1; \
	exit $$status

# The mutants take the cores that the tests leave idle, so a mutant's runs
# may wait, and they get a longer time-out.
ci-mutants:
	nice -n 10 $(MAKE) --no-print-directory mutants MUTANT_TIMEOUT=1800

lint: lint-verilator lint-slang

# Blocks that layout takes at a reduced size are linted at that size too.
LINT_BLOCKS := $(filter-out default,$(patsubst %.VERILOG_TOP_PARAMS,%,$(filter %.VERILOG_TOP_PARAMS,$(.VARIABLES))))

lint-verilator: $(addprefix lint-verilator-,$(LINT_BLOCKS))
	verilator --lint-only -Wall rtl/lint/waivers.vlt -f $(RTL_F) --top-module $(TOP)

lint-verilator-%:
	verilator --lint-only -Wall rtl/lint/waivers.vlt rtl/lint/waivers_block.vlt -f $(RTL_F) \
	  --top-module $* $(foreach param,$(call pnr_params,$*),-G$(param))

# Casts that pin the width of a wrapping difference are kept for the reader,
# although the operands already have that width.
SLANG_OPTS := --quiet -Wextra -Wno-useless-cast -Werror

lint-slang: $(addprefix lint-slang-,$(LINT_BLOCKS))
	slang $(SLANG_OPTS) -f $(RTL_F) --top $(TOP)

lint-slang-%:
	slang $(SLANG_OPTS) -f $(RTL_F) --top $* $(foreach param,$(call pnr_params,$*),-G $(param))

elab:
	$(ELAB_CMD) --top $(TOP) -f $(RTL_F)

test:
	python3 dv/regress.py --jobs $(JOBS) --build $(BUILD)/regress --times $(BUILD)/regress/times.txt $(if $(FILTER),--filter '$(FILTER)') $(SEED_OPT) $(COV_OPT) $(if $(FULL),--full) $(if $(INIT_OFFSET),--init-offset $(INIT_OFFSET))

# The runs of dv/known_failures.txt at their listed seeds, and how each ended
known-check:
	python3 dv/regress.py --known-check --jobs $(JOBS) --build $(BUILD)/regress

# Every seed, and every test at its listed length in both simulators
test-full:
	$(MAKE) --no-print-directory test SEEDS=all FULL=1

# The runs make test would start here, and those it leaves out
test-list:
	python3 dv/regress.py --list --jobs $(JOBS) $(if $(FILTER),--filter '$(FILTER)') $(SEED_OPT) $(if $(FULL),--full)

test-unit:
	python3 dv/regress.py --jobs $(JOBS) --build $(BUILD)/regress --filter '^unit\.$(FILTER)' $(SEED_OPT) $(COV_OPT)

test-top:
	python3 dv/regress.py --jobs $(JOBS) --build $(BUILD)/regress --filter '^top\.$(FILTER)' $(SEED_OPT) $(COV_OPT)

# Without COVERAGE the first-seed Verilator runs are made here first.
coverage:
	$(if $(COVERAGE),,python3 dv/regress.py --sims v --seeds first --jobs $(JOBS) --build $(BUILD)/regress --coverage $(COV_DIR)/dat)
	python3 dv/coverage/report.py --dat-dir $(COV_DIR)/dat --out $(COV_DIR)
	python3 dv/top/cover_points.py --dat $(COV_DIR)/merged.dat --misses $(COVER_MISSES)

MODEL_C       := dv/model/ilc_model.c dv/model/ilc_nand_model.c dv/model/ilc_sb.c
MODEL_VECTORS := dv/tests/cases/bch_galois_vectors.txt

# The self-test, then the model against the galois results stored in
# MODEL_VECTORS. This is the model check of make ci, and it needs no galois.
model-check-vectors:
	mkdir -p $(BUILD)/model
	cc -O2 -DILC_NO_DPI -o $(BUILD)/model/selftest dv/model/selftest.c $(MODEL_C)
	$(BUILD)/model/selftest
	python3 dv/model/check_galois.py --build $(BUILD)/model --vectors $(MODEL_VECTORS)

# The self-test, then the model against galois run here (outside CI, about
# 5 CPU minutes)
model-check:
	mkdir -p $(BUILD)/model
	cc -O2 -DILC_NO_DPI -o $(BUILD)/model/selftest dv/model/selftest.c $(MODEL_C)
	$(BUILD)/model/selftest
	python3 dv/model/check_galois.py --build $(BUILD)/model --jobs $(JOBS)

# Rewrites MODEL_VECTORS with galois (outside CI). Commit the file together
# with any change to the script's generation part.
model-vectors:
	python3 dv/model/check_galois.py --write $(MODEL_VECTORS) --jobs $(JOBS)

mutants:
	python3 dv/mutants/run.py --build $(BUILD)/mutants $(if $(MUTANT_TIMEOUT),--timeout $(MUTANT_TIMEOUT)) $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS))

# Each fault of dv/mutants/planted.tsv on a copy of the tree, which its test must fail
planted:
	python3 dv/mutants/run.py --planted --build $(BUILD)/planted

# Every dv/formal/*/*.sby, three at a time, or one a core on fewer cores
FORMAL_JOBS ?=

formal:
	python3 dv/formal/run.py $(if $(FORMAL_JOBS),--jobs $(FORMAL_JOBS)) --build $(abspath $(BUILD))/formal

.PHONY: synth
synth:
	$(SYNTH_CMD)

# RAM wrappers on flops and on the macro models, each checked against a word model
.PHONY: ram-check
ram-check:
	python3 dv/regress.py --jobs $(JOBS) --build $(BUILD)/regress --filter '^unit\.ram\.' --seeds all

clean:
	rm -rf $(BUILD)
