[tasks]
profile0
profile1

[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
profile0: read_slang -D FORMAL -G PROFILE=0 --top scd_bank_formal scd_bank.v scd_bank_cfg.v scd_bank_delay.v scd_bank_place.v scd_bank_slot.v scd_bank_state.v scd_bank_timer.v scd_bank_timer_array.v scd_bank_timing.v scd_bank_rules.sv scd_bank_formal.sv
profile1: read_slang -D FORMAL -G PROFILE=1 --top scd_bank_formal scd_bank.v scd_bank_cfg.v scd_bank_delay.v scd_bank_place.v scd_bank_slot.v scd_bank_state.v scd_bank_timer.v scd_bank_timer_array.v scd_bank_timing.v scd_bank_rules.sv scd_bank_formal.sv
prep -top scd_bank_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/common/scd_defs.vh
../../rtl/bank/scd_bank.v
../../rtl/bank/scd_bank_cfg.v
../../rtl/bank/scd_bank_delay.v
../../rtl/bank/scd_bank_place.v
../../rtl/bank/scd_bank_slot.v
../../rtl/bank/scd_bank_state.v
../../rtl/bank/scd_bank_timer.v
../../rtl/bank/scd_bank_timer_array.v
../../rtl/bank/scd_bank_timing.v
../sva/scd_bank_rules.sv
scd_bank_formal.sv
