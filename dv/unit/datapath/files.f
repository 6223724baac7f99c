-Irtl/common
rtl/common/scd_fifo.v
rtl/common/scd_ram_1r1w.v
rtl/common/scd_secded_enc.v
rtl/common/scd_secded_dec.v
rtl/common/scd_dbi.v
rtl/common/scd_wcrc.v
rtl/datapath/scd_datapath_wr.v
rtl/datapath/scd_datapath_tag_info.v
rtl/datapath/scd_datapath_tag_issue.v
rtl/datapath/scd_datapath_tag_walk.v
rtl/datapath/scd_datapath_tag_line.v
rtl/datapath/scd_datapath_tag.v
rtl/datapath/scd_datapath_rd.v
rtl/datapath/scd_datapath_rmw.v
rtl/datapath/scd_datapath.v
dv/sva/scd_secded_enc_checker.sv
dv/sva/scd_secded_dec_checker.sv
dv/sva/scd_dbi_checker.sv
dv/sva/scd_datapath_wr_checker.sv
dv/sva/scd_datapath_tag_line_checker.sv
dv/sva/scd_datapath_tag_checker.sv
dv/sva/scd_datapath_rd_checker.sv
dv/sva/scd_datapath_rmw_checker.sv
dv/sva/scd_datapath_checker.sv
dv/unit/datapath/datapath_model.sv
dv/unit/datapath/tb_datapath.sv
