[tasks]
read
write
read_cover
write_cover

[options]
read: mode bmc
read: depth 8
write: mode bmc
write: depth 8
read_cover: mode cover
read_cover: vcd off
read_cover: depth 8
write_cover: mode cover
write_cover: vcd off
write_cover: depth 8

[engines]
read: abc bmc3
write: abc bmc3
read_cover: smtbmc yices
write_cover: smtbmc yices

[script]
write_cover: read_slang -D FORMAL -G WRITES=1 -I common --top scd_axi_formal common/scd_fifo.v common/scd_ram_1r1w.v axi/scd_axi_port*.v scd_axi_order_rules.sv scd_axi_formal.sv
read_cover: read_slang -D FORMAL -I common --top scd_axi_formal common/scd_fifo.v common/scd_ram_1r1w.v axi/scd_axi_port*.v scd_axi_order_rules.sv scd_axi_formal.sv
read: read_slang -D FORMAL -I common --top scd_axi_formal common/scd_fifo.v common/scd_ram_1r1w.v axi/scd_axi_port*.v scd_axi_order_rules.sv scd_axi_formal.sv
write: read_slang -D FORMAL -G WRITES=1 -I common --top scd_axi_formal common/scd_fifo.v common/scd_ram_1r1w.v axi/scd_axi_port*.v scd_axi_order_rules.sv scd_axi_formal.sv
prep -top scd_axi_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq
opt -fast

[files]
../../rtl/common
../../rtl/axi
../sva/scd_axi_order_rules.sv
scd_axi_formal.sv
