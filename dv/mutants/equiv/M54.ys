# M54: the loop over the column sources of eight bits runs once more and
# writes source slot SCD_BSRC_C10_BASE from a select past the end of
# c8_rem. The loop over the ten-bit column sources writes that slot again
# later in the same block, so the source bus is unchanged.
read_slang -I@ROOT@/rtl/common @ROOT@/rtl/bank/scd_bank_lanes.v @ROOT@/rtl/bank/scd_bank_delay.v --top scd_bank_lanes
hierarchy -top scd_bank_lanes
proc
flatten
rename scd_bank_lanes gold
design -stash gold

read_slang -Wno-range-oob -Wno-index-oob -I@ROOT@/rtl/common @GATE@ @ROOT@/rtl/bank/scd_bank_delay.v --top scd_bank_lanes
hierarchy -top scd_bank_lanes
proc
flatten
rename scd_bank_lanes gate
design -stash gate

# Both designs side by side, every output matched by name
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
