# ============================================================================
# synth.mk : full-size synthesis and timing on ASAP7
# ============================================================================
SYNTH_WORK ?= $(CURDIR)/build/synth
NUM_CORES  ?= $(shell nproc)

SYNTH_FLOW  = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
              WORK_HOME=$(SYNTH_WORK) \
              NUM_CORES=$(NUM_CORES) \
              $(if $(SYNTH_TOP),SYNTH_TOP=$(SYNTH_TOP))

.PHONY: synth

SYNTH_UNIT = $(or $(SYNTH_TOP),scd_top)

# Yosys netlist, STA of it at both corners, then a reset from X of it
synth:
	@test -d "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/synth_timing.tcl RUN_LOG_NAME_STEM=1_4_synth_timing
	FLOW_HOME=$(FLOW_HOME) bash syn/pnr_xreset.sh \
	  $(SYNTH_WORK)/results/asap7/$(SYNTH_UNIT)/base/1_2_yosys.v $(SYNTH_UNIT) \
	  $(SYNTH_WORK)/xreset/$(SYNTH_UNIT)
