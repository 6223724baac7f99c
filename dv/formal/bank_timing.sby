[tasks]
profile0
profile1

[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
profile0: read_slang -D FORMAL -G PROFILE=0 -I common --top scd_bank_formal bank/*.v scd_bank_rules.sv scd_bank_formal.sv
profile1: read_slang -D FORMAL -G PROFILE=1 -I common --top scd_bank_formal bank/*.v scd_bank_rules.sv scd_bank_formal.sv
prep -top scd_bank_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/common
../../rtl/bank
../sva/scd_bank_rules.sv
scd_bank_formal.sv
