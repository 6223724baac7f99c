# M34: the rank loop of the mode tracking runs once more, for r equal to
# RANKS. That pass only writes bits past the end of its vectors, which the
# language ignores. Its selects are out of range on purpose, so the gate is
# read with those slang errors turned off.
read_slang -I@ROOT@/rtl/common @ROOT@/rtl/err/scd_err_hist.v --top scd_err_hist
hierarchy -top scd_err_hist
proc
memory
rename scd_err_hist gold
design -stash gold

read_slang -Wno-range-oob -Wno-index-oob -I@ROOT@/rtl/common @GATE@ --top scd_err_hist
hierarchy -top scd_err_hist
proc
memory
rename scd_err_hist gate
design -stash gate

# Both designs side by side, every output and register matched by name
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
