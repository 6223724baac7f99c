# M52: the delay loop runs once more, for k equal to COUNT. That pass reads
# delay past its end and writes rem and mask past their ends, which the
# language ignores, and sum and q are only scratch variables of the block.
# The proof is made in scd_bank_lanes, which holds every instance of the
# module with the parameters of the design.
read_slang -I@ROOT@/rtl/common @ROOT@/rtl/bank/scd_bank_lanes.v @ROOT@/rtl/bank/scd_bank_delay.v --top scd_bank_lanes
hierarchy -top scd_bank_lanes
proc
flatten
rename -hide w:*.k w:*.p w:*.q w:*.sum
rename scd_bank_lanes gold
design -stash gold

read_slang -Wno-range-oob -Wno-index-oob -I@ROOT@/rtl/common @ROOT@/rtl/bank/scd_bank_lanes.v @GATE@ --top scd_bank_lanes
hierarchy -top scd_bank_lanes
proc
flatten
rename -hide w:*.k w:*.p w:*.q w:*.sum
rename scd_bank_lanes gate
design -stash gate

# Both designs side by side, every output matched by name. The scratch
# variables of the delay block end with other values in the gate, so they
# are not matched.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
