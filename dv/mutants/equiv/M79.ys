# M79: the pattern loop of the training write data runs once more, for beat
# equal to BEATS. That pass only writes bits past the end of trn_wdata,
# which the language ignores. The submodules are black boxes in both
# designs, so the proof holds for any behaviour of theirs, and the gate is
# read with the out-of-range errors of slang turned off.
read_slang --keep-hierarchy -I@ROOT@/rtl/common @ROOT@/rtl/train/scd_train.v @ROOT@/rtl/train/scd_train_regs.v @ROOT@/rtl/train/scd_train_seq.v @ROOT@/rtl/train/scd_train_cmd.v @ROOT@/rtl/train/scd_train_mode.v @ROOT@/rtl/train/scd_train_sample.v @ROOT@/rtl/train/scd_train_result.v @ROOT@/rtl/train/scd_train_sweep.v @ROOT@/rtl/train/scd_train_win.v --top scd_train
blackbox scd_train_regs$* scd_train_seq$* scd_train_cmd$* scd_train_result$* scd_train_sweep$*
hierarchy -top scd_train
proc
memory
rename scd_train gold
design -stash gold

read_slang --keep-hierarchy -Wno-range-oob -Wno-index-oob -I@ROOT@/rtl/common @GATE@ @ROOT@/rtl/train/scd_train_regs.v @ROOT@/rtl/train/scd_train_seq.v @ROOT@/rtl/train/scd_train_cmd.v @ROOT@/rtl/train/scd_train_mode.v @ROOT@/rtl/train/scd_train_sample.v @ROOT@/rtl/train/scd_train_result.v @ROOT@/rtl/train/scd_train_sweep.v @ROOT@/rtl/train/scd_train_win.v --top scd_train
blackbox scd_train_regs$* scd_train_seq$* scd_train_cmd$* scd_train_result$* scd_train_sweep$*
hierarchy -top scd_train
proc
memory
rename scd_train gate
design -stash gate

# Both designs side by side with one copy of the black boxes, every output
# and register matched by name
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
design -copy-from gold =A:blackbox
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
