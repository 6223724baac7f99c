-Irtl/common
rtl/common/scd_fifo.v
rtl/common/scd_ram_1r1w.v
rtl/axi/scd_axi_port_check.v
rtl/axi/scd_axi_port_rd_req.v
rtl/axi/scd_axi_port_rd_ret.v
rtl/axi/scd_axi_port_wr.v
rtl/axi/scd_axi_port.v
dv/sva/scd_axi_port_checker.sv
dv/sva/scd_axi_order_rules.sv
dv/sva/scd_axi_order_checker.sv
dv/sva/scd_axi_order_bind.sv
dv/unit/axi_port/axi_port_model.sv
dv/unit/axi_port/tb_axi_port.sv
