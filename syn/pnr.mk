# ============================================================================
# pnr.mk : unit place and route with post-route checks, ASAP7
# ============================================================================
PNR_WORK ?= $(CURDIR)/build/pnr
PNR_TOP  ?= scd_err scd_dfi
NUM_CORES ?= $(shell nproc)

# Reduced size: PNR_PARAMS holds parameter and value pairs for the unit
# (RANKS 1 BANKS_PER_GROUP 2), and the layout goes to its own variant.
PNR_PARAMS  ?=
PNR_VARIANT  = $(if $(strip $(PNR_PARAMS)),reduced,base)

PNR_FLOW  = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
            WORK_HOME=$(PNR_WORK) \
            NUM_CORES=$(NUM_CORES) \
            FLOW_VARIANT=$(PNR_VARIANT) \
            $(if $(strip $(PNR_PARAMS)),VERILOG_TOP_PARAMS="$(PNR_PARAMS)")

.PHONY: pnr

# Each unit to detailed route, then the checks of its routed layout and a
# reset from X of its routed netlist. The report step pipes its log through
# tee and so loses the exit status, so the verdict is read from the last
# line of its own summary.
pnr:
	@test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(strip $(PNR_TOP))" || { echo "pnr: PNR_TOP is empty"; exit 1; }
	@failed=""; \
	for unit in $(PNR_TOP); do \
	  results=$(PNR_WORK)/results/asap7/$$unit/$(PNR_VARIANT); \
	  summary=$(PNR_WORK)/reports/asap7/$$unit/$(PNR_VARIANT)/pnr_check.txt; \
	  rm -f $$summary $$results/5_4_pnr.v; \
	  $(PNR_FLOW) SYNTH_TOP=$$unit route && \
	  $(PNR_FLOW) SYNTH_TOP=$$unit run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl \
	    RUN_LOG_NAME_STEM=5_4_pnr_check; \
	  FLOW_HOME=$(FLOW_HOME) bash syn/pnr_xreset.sh $$results/5_4_pnr.v $$unit \
	    $(PNR_WORK)/xreset/$$unit/$(PNR_VARIANT) > $$results/xreset.txt; \
	  xreset=$$?; \
	  if test -f $$summary && test "$$(tail -n 1 $$summary)" = "PASS" && test $$xreset = 0; then \
	    echo "pnr $$unit: PASS"; \
	  else \
	    echo "pnr $$unit: FAIL"; \
	    failed="$$failed $$unit"; \
	  fi; \
	done; \
	for unit in $(PNR_TOP); do \
	  cat $(PNR_WORK)/reports/asap7/$$unit/$(PNR_VARIANT)/pnr_check.txt 2>/dev/null; \
	  cat $(PNR_WORK)/results/asap7/$$unit/$(PNR_VARIANT)/xreset.txt 2>/dev/null; \
	done; \
	if test -n "$$failed"; then echo "pnr failed:$$failed"; exit 1; fi
