[tasks]
port

[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -D FORMAL -I common --top scd_axi_formal common/scd_fifo.v common/scd_ram_1r1w.v axi/scd_axi_port*.v scd_axi_order_rules.sv scd_axi_formal.sv
prep -top scd_axi_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/common
../../rtl/axi
../sva/scd_axi_order_rules.sv
scd_axi_formal.sv
