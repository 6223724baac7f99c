# M38: the extra pass of the median loop has m equal to MEAS_MAX, 7, and
# meas_count is three bits wide, so its guard m < meas_count never holds.
read_slang -I@ROOT@/rtl/common @ROOT@/rtl/train/scd_drift_lane.v --top scd_drift_lane
hierarchy -top scd_drift_lane
proc
memory
rename -hide w:m
rename scd_drift_lane gold
design -stash gold

read_slang -I@ROOT@/rtl/common @GATE@ --top scd_drift_lane
hierarchy -top scd_drift_lane
proc
memory
rename -hide w:m
rename scd_drift_lane gate
design -stash gate

# Both designs side by side, every output and register matched by name.
# The loop variable ends one count higher in the gate, so it is not matched.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
