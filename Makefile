# ============================================================================
# Makefile : lint, elaboration, tests and models
# ============================================================================
BUILD   ?= build
BUILDS  ?= default minimal
JOBS    ?= $(shell nproc)

export BUILD JOBS

.PHONY: all lint elab test test-unit test-top sweep soak mutants formal formal-full formal-bugs coverage model clean

all: lint elab test

# Verilator -Wall and slang on each shipped build
lint:
	@for b in $(BUILDS); do \
	  echo "lint $$b: verilator"; \
	  verilator --lint-only -Wall rtl/lint.vlt -f rtl/scd_$$b.f --top-module scd_top || exit 1; \
	  echo "lint $$b: slang"; \
	  slang -q -f rtl/scd_$$b.f --top scd_top || exit 1; \
	done

# Yosys elaboration: no latch, loop, undriven or multiply driven net
elab:
	@for b in $(BUILDS); do \
	  bash syn/elab.sh $$b || exit 1; \
	done

test:
	@bash dv/scripts/run_tests.sh all

test-unit:
	@bash dv/scripts/run_tests.sh unit

test-top:
	@bash dv/scripts/run_tests.sh top

# Long measurements outside CI: the firmware sweep of random traffic
sweep:
	@bash dv/scripts/run_tests.sh long

# Deliberate one-line faults, each run on a copy against its unit test
mutants:
	@bash dv/mutants/run.sh

# SymbiYosys proofs at small size
formal:
	@bash dv/formal/run.sh

# The long proof tasks (full_*), not run by the formal target
formal-full:
	@FORMAL_FULL=1 bash dv/formal/run.sh

# Each proof against the deliberate test bug copies of dv/formal/bugs.tsv
formal-bugs:
	@bash dv/formal/bugs.sh

# Mixed-fault soak of the default build, seeds from SOAK_SEEDS
soak:
	@bash dv/scripts/soak.sh

# Line, branch and cover point figures merged from the data of make test
coverage:
	@bash dv/scripts/coverage.sh

-include model/model.mk
-include syn/synth.mk
-include syn/pnr.mk

clean:
	rm -rf $(BUILD)
