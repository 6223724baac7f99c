# ============================================================================
# Makefile : lint, elaboration, tests and models
# ============================================================================
BUILD   ?= build
BUILDS  ?= default minimal
JOBS    ?= $(shell nproc)

export BUILD JOBS

.PHONY: all lint elab test test-unit test-top sweep soak mutants formal formal-full formal-bugs coverage model netlist-test clean

all: lint elab test

# Verilator -Wall and slang on each shipped build, both builds at once, and
# every mutant and formal test bug row still on its line
lint:
	@mkdir -p $(BUILD)/lint; pids=""; \
	for b in $(BUILDS); do \
	  ( echo "lint $$b: verilator" && \
	    verilator --lint-only -Wall rtl/lint.vlt -f rtl/scd_$$b.f --top-module scd_top && \
	    echo "lint $$b: slang" && \
	    slang -q -f rtl/scd_$$b.f --top scd_top ) >$(BUILD)/lint/$$b.log 2>&1 & \
	  pids="$$pids $$!"; \
	done; \
	fail=0; set -- $$pids; \
	for b in $(BUILDS); do \
	  wait $$1 || fail=1; shift; cat $(BUILD)/lint/$$b.log; \
	done; \
	[ $$fail -eq 0 ] || exit 1
	@echo "lint: mutant and formal test bug rows"
	@for table in dv/mutants/mutants.tsv dv/formal/bugs.tsv; do \
	  grep -v '^#' $$table | tail -n +2 | \
	  while IFS="$$(printf '\t')" read -r id file line old new rest; do \
	    python3 dv/mutants/apply.py "$$file" "$$line" "$$old" "$$new" /dev/null || \
	      { echo "lint: $$id no longer matches $$file:$$line"; exit 1; }; \
	  done || exit 1; \
	done

# Yosys elaboration of both builds at once: no latch, loop, undriven or
# multiply driven net
elab:
	@mkdir -p $(BUILD)/elab; pids=""; \
	for b in $(BUILDS); do \
	  bash syn/elab.sh $$b >$(BUILD)/elab/$$b.out 2>&1 & \
	  pids="$$pids $$!"; \
	done; \
	fail=0; set -- $$pids; \
	for b in $(BUILDS); do \
	  wait $$1 || fail=1; shift; cat $(BUILD)/elab/$$b.out; \
	done; \
	[ $$fail -eq 0 ] || exit 1

test:
	@bash dv/scripts/run_tests.sh all

test-unit:
	@bash dv/scripts/run_tests.sh unit

test-top:
	@bash dv/scripts/run_tests.sh top

# Long measurements outside CI: the firmware sweep of random traffic
sweep:
	@bash dv/scripts/run_tests.sh long target_random_sweep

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

# Mixed-fault soak of the default build, one run per seed of the long list
soak:
	@JOBS=$${JOBS:-2} bash dv/scripts/run_tests.sh long soak_long

# Line, branch and cover point figures merged from the data of make test
coverage:
	@bash dv/scripts/coverage.sh

-include model/model.mk
-include syn/synth.mk
-include syn/pnr.mk

# One top-level test with the make synth netlists of NETLIST_UNIT in place
# of their RTL
NETLIST_UNIT ?= scd_err
NETLIST_TEST ?= ddr4_1600_interleave
NETLIST_SEED ?= 1

netlist-test:
	@bash syn/netlist_test.sh $(NETLIST_TEST) $(NETLIST_SEED) \
	  $(foreach u,$(NETLIST_UNIT),$(u)=$(SYNTH_WORK)/results/asap7/$(u)/base/1_2_yosys.v)

clean:
	rm -rf $(BUILD)
