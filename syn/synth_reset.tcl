# ============================================================================
# synth_reset.tcl : stock synthesis with kept reset gates
# ============================================================================
# The stock script is run unchanged. Its flop mapping step is wrapped so that
# every flop with a synchronous reset or set first gets its reset gate as a
# standard cell (scd_reset_map.v), which ABC then leaves alone.
proc dfflibmap {args} {
  yosys techmap -map $::env(SCD_RESET_MAP) t:\$_SDFF_* t:\$_SDFFE_* t:\$_SDFFCE_*
  yosys techmap
  yosys select -assert-none t:\$_SDFF_* t:\$_SDFFE_* t:\$_SDFFCE_*
  yosys dfflibmap {*}$args
}

source $::env(SCRIPTS_DIR)/synth.tcl
