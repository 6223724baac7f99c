[tasks]
profile0
profile1
full_profile1
full_free

[options]
mode bmc
profile0: depth 9
profile1: depth 9
full_profile1: depth 10
full_free: depth 9

[engines]
abc bmc3

[script]
profile0: read_slang -D FORMAL -G PROFILE=0 -I common --top scd_dfi_timing_formal common/scd_ram_1r1w.v bank/*.v dfi/*.v scd_bank_rules.sv scd_dfi_rules.sv scd_dfi_timing_formal.sv
profile1: read_slang -D FORMAL -G PROFILE=1 -I common --top scd_dfi_timing_formal common/scd_ram_1r1w.v bank/*.v dfi/*.v scd_bank_rules.sv scd_dfi_rules.sv scd_dfi_timing_formal.sv
full_profile1: read_slang -D FORMAL -G PROFILE=1 -I common --top scd_dfi_timing_formal common/scd_ram_1r1w.v bank/*.v dfi/*.v scd_bank_rules.sv scd_dfi_rules.sv scd_dfi_timing_formal.sv
full_free: read_slang -D FORMAL -I common --top scd_dfi_timing_formal common/scd_ram_1r1w.v bank/*.v dfi/*.v scd_bank_rules.sv scd_dfi_rules.sv scd_dfi_timing_formal.sv
prep -top scd_dfi_timing_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/common
../../rtl/bank
../../rtl/dfi
../sva/scd_bank_rules.sv
../sva/scd_dfi_rules.sv
scd_dfi_timing_formal.sv
