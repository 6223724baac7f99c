// ============================================================================
// scd_cover_datapath.sv : ECC, DBI and write CRC cover points
// ============================================================================
`include "scd_defs.vh"

module scd_cover_datapath (
    input logic                           clk,
    input logic                           rst_n,
    input logic [`SCD_FEAT_W-1:0]         cfg_feat,
    input logic                           m_wbeat_valid,
    input logic [`SCD_BURST_MASK_W-1:0]   m_wbeat_mask_n,
    input logic                           m_wbeat_bl10,
    input logic [`SCD_PHASES-1:0]         s_rword_valid,
    input logic [`SCD_BURST_MASK_W-1:0]   s_rword_dbi_n,
    input logic                           ecc_ce,
    input logic                           ecc_ue,
    input logic [1:0]                     ecc_src
);
  localparam int MW = `SCD_PHASE_MASK_W;

  bit read_inverted;

  always_comb begin
    read_inverted = 0;
    for (int p = 0; p < `SCD_PHASES; p++)
      if (s_rword_valid[p] && s_rword_dbi_n[p*MW+:MW] != '1) read_inverted = 1;
  end

  // ==========================================================================
  // ECC events by source
  // ==========================================================================
  cover_ecc_read_corrected: cover property (@(posedge clk) disable iff (!rst_n) ecc_ce && ecc_src == 2'd0);
  cover_ecc_read_uncorrectable: cover property (@(posedge clk) disable iff (!rst_n) ecc_ue && ecc_src == 2'd0);
  cover_ecc_rmw_corrected: cover property (@(posedge clk) disable iff (!rst_n) ecc_ce && ecc_src == 2'd1);
  cover_ecc_scrub_corrected: cover property (@(posedge clk) disable iff (!rst_n) ecc_ce && ecc_src == 2'd2);

  // ==========================================================================
  // Data bus inversion and write CRC
  // ==========================================================================
  cover_dbi_write: cover property (@(posedge clk) disable iff (!rst_n)
                                   m_wbeat_valid && cfg_feat[`SCD_FEAT_WDBI] && m_wbeat_mask_n != '1);
  cover_dbi_read: cover property (@(posedge clk) disable iff (!rst_n) cfg_feat[`SCD_FEAT_RDBI] && read_inverted);
  cover_wcrc_burst: cover property (@(posedge clk) disable iff (!rst_n) m_wbeat_valid && m_wbeat_bl10);
endmodule
