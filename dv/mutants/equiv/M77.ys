# M77: the precharge pick's valid register resets to one. Its only use is
# pre_valid, which is masked by the stale drop while exact_ok_reg holds its
# reset value of zero, and from the first clock after reset the register
# follows next_valid in both designs. The register itself differs for one
# clock, so it is not matched.
read_slang -I@ROOT@/rtl/common @ROOT@/rtl/sched/scd_sched_pre_pick.v @ROOT@/rtl/sched/scd_sched_first.v --top scd_sched_pre_pick
hierarchy -top scd_sched_pre_pick
flatten
proc
memory
rename -hide w:pick_valid_reg
rename scd_sched_pre_pick gold
design -stash gold

read_slang -I@ROOT@/rtl/common @GATE@ @ROOT@/rtl/sched/scd_sched_first.v --top scd_sched_pre_pick
hierarchy -top scd_sched_pre_pick
flatten
proc
memory
rename -hide w:pick_valid_reg
rename scd_sched_pre_pick gate
design -stash gate

# Both designs side by side, every output and other register matched by name
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
