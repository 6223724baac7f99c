// ============================================================================
// scd_tb_cover_bind.sv : cover point checkers bound into the design
// ============================================================================
`define SCD_TB_COVER_PORTS(sig) \
  {s_axi3_``sig, s_axi2_``sig, s_axi1_``sig, s_axi0_``sig}

bind scd_top scd_cover_axi u_cover_axi (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(`SCD_TB_COVER_PORTS(awvalid)),
    .awready(`SCD_TB_COVER_PORTS(awready)),
    .awaddr (`SCD_TB_COVER_PORTS(awaddr)),
    .awlen  (`SCD_TB_COVER_PORTS(awlen)),
    .awsize (`SCD_TB_COVER_PORTS(awsize)),
    .awburst(`SCD_TB_COVER_PORTS(awburst)),
    .awlock (`SCD_TB_COVER_PORTS(awlock)),
    .wvalid (`SCD_TB_COVER_PORTS(wvalid)),
    .wready (`SCD_TB_COVER_PORTS(wready)),
    .bvalid (`SCD_TB_COVER_PORTS(bvalid)),
    .bready (`SCD_TB_COVER_PORTS(bready)),
    .arvalid(`SCD_TB_COVER_PORTS(arvalid)),
    .arready(`SCD_TB_COVER_PORTS(arready)),
    .araddr (`SCD_TB_COVER_PORTS(araddr)),
    .arlen  (`SCD_TB_COVER_PORTS(arlen)),
    .arsize (`SCD_TB_COVER_PORTS(arsize)),
    .arburst(`SCD_TB_COVER_PORTS(arburst)),
    .arlock (`SCD_TB_COVER_PORTS(arlock)),
    .rvalid (`SCD_TB_COVER_PORTS(rvalid)),
    .rready (`SCD_TB_COVER_PORTS(rready)),
    .psel   (s_apb_psel)
);
`undef SCD_TB_COVER_PORTS

bind scd_top scd_cover_dfi u_cover_dfi (
    .clk        (clk),
    .rst_n      (rst_n),
    .ctrlupd_req(m_dfi_ctrlupd_req),
    .ctrlupd_ack(m_dfi_ctrlupd_ack),
    .phyupd_req (m_dfi_phyupd_req),
    .phyupd_ack (m_dfi_phyupd_ack),
    .tap_valid  (m_phy_tap_valid),
    .tap_ready  (m_phy_tap_ready),
    .tap_kind   (m_phy_tap_kind),
    .tap_value  (m_phy_tap_value),
    .psel       (s_apb_psel),
    .penable    (s_apb_penable),
    .pwrite     (s_apb_pwrite),
    .pready     (s_apb_pready),
    .paddr      (s_apb_paddr),
    .prdata     (s_apb_prdata)
);

bind scd_arb_map scd_cover_arb u_cover_arb (.*);
bind scd_sched scd_cover_sched #(
    .RANKS          (RANKS),
    .BANKS_PER_GROUP(BANKS_PER_GROUP),
    .RD_ENTRIES     (RD_ENTRIES),
    .WR_ENTRIES     (WR_ENTRIES)
) u_cover_sched (.*);
bind scd_refresh_pm scd_cover_refresh #(.RANKS(RANKS)) u_cover_refresh (.*);
bind scd_err scd_cover_err #(.RANKS(RANKS)) u_cover_err (.*);
bind scd_datapath scd_cover_datapath u_cover_datapath (.*);
