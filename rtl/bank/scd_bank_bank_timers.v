// ============================================================================
// scd_bank_bank_timers.v : timers, legal phases and hints of one bank
// ============================================================================
`include "scd_defs.vh"
`include "scd_bank_defs.vh"

module scd_bank_bank_timers (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [            `SCD_PHASES-1:0] allowed,
    input  wire [         `SCD_BSRC_N*16-1:0] src_rem,
    input  wire [`SCD_BSRC_N*`SCD_PHASES-1:0] src_mask,
    input  wire [`SCD_BSRC_N*`SCD_PHASES-1:0] src_soon,
    input  wire [        `SCD_BSRC_RST_N-1:0] restart,
    // commands placed on this bank
    input  wire                               a_hit,
    input  wire                               p_hit,
    input  wire                               c_hit,
    input  wire                               c_write,
    input  wire                               c_ap,
    input  wire                               m_hit,
    input  wire                               m_act,
    input  wire                               m_rd,
    input  wire                               m_wr,
    input  wire                               m_ap,
    input  wire                               m_pre,
    input  wire                               m_prea,
    // group and rank terms
    input  wire [            `SCD_PHASES-1:0] group_act_mask,
    input  wire [            `SCD_PHASES-1:0] group_rd_mask,
    input  wire [            `SCD_PHASES-1:0] group_wr_mask,
    input  wire [            `SCD_PHASES-1:0] group_act_hint,
    input  wire [            `SCD_PHASES-1:0] group_rd_hint,
    input  wire [            `SCD_PHASES-1:0] group_wr_hint,
    input  wire [            `SCD_PHASES-1:0] rank_act_mask,
    input  wire [            `SCD_PHASES-1:0] rank_rd_mask,
    input  wire [            `SCD_PHASES-1:0] rank_wr_mask,
    input  wire [            `SCD_PHASES-1:0] rank_pre_mask,
    input  wire [            `SCD_PHASES-1:0] rank_act_hint,
    input  wire [            `SCD_PHASES-1:0] rank_rd_hint,
    input  wire [            `SCD_PHASES-1:0] rank_wr_hint,
    input  wire [            `SCD_PHASES-1:0] rank_pre_hint,
    // legal phases of the current clock
    output wire [            `SCD_PHASES-1:0] act_mask,
    output wire [            `SCD_PHASES-1:0] rd_mask,
    output wire [            `SCD_PHASES-1:0] wr_mask,
    output wire [            `SCD_PHASES-1:0] pre_mask,
    output wire [            `SCD_PHASES-1:0] closed_part,
    output wire [            `SCD_PHASES-1:0] open_part,
    // ready hints for the next clock
    output wire                               hint_act,
    output wire                               hint_rd,
    output wire                               hint_wr,
    output wire                               hint_pre
);

  localparam NP = `SCD_PHASES;

  // ==========================================================================
  // Timer table
  // ==========================================================================
  localparam K_RCD = 0;
  localparam K_RAS = 1;
  localparam K_RC = 2;
  localparam K_RTP = 3;
  localparam K_WR = 4;
  localparam K_RP = 5;
  localparam K_AP = 6;
  localparam K_N = 7;

  // width, scheduler source and maintenance source, last timer first
  localparam [K_N*5-1:0] K_WIDTHS = {5'd10, 5'd8, 5'd10, 5'd8, 5'd10, 5'd8, 5'd8};
  localparam [K_N*`SCD_BSRC_W-1:0] K_A_SRC = {
    `SCD_BSRC_C10_AP,
    `SCD_BSRC_P_RP,
    `SCD_BSRC_C10_WR,
    `SCD_BSRC_C8_RTP,
    `SCD_BSRC_A_RC,
    `SCD_BSRC_A_RAS,
    `SCD_BSRC_A_RCD
  };
  localparam [K_N*`SCD_BSRC_W-1:0] K_B_SRC = {
    `SCD_BSRC_M_AP,
    `SCD_BSRC_M8_RP,
    `SCD_BSRC_M10_WR,
    `SCD_BSRC_M8_RTP,
    `SCD_BSRC_M10_RC,
    `SCD_BSRC_M8_RAS,
    `SCD_BSRC_M8_RCD
  };
  localparam [K_N*`SCD_BSRC_W-1:0] K_R_SRC = {
    `SCD_BSRC_R_AP,
    `SCD_BSRC_R_RP,
    `SCD_BSRC_R_WR,
    `SCD_BSRC_R_RTP,
    `SCD_BSRC_R_RC,
    `SCD_BSRC_R_RAS,
    `SCD_BSRC_R_RCD
  };

  wire [   K_N-1:0] a_upd;
  wire [   K_N-1:0] b_upd;
  wire [K_N*NP-1:0] t_mask;
  wire [K_N*NP-1:0] t_hint;

  assign a_upd[K_RCD] = a_hit;
  assign b_upd[K_RCD] = m_hit & m_act;
  assign a_upd[K_RAS] = a_hit;
  assign b_upd[K_RAS] = m_hit & m_act;
  assign a_upd[K_RC]  = a_hit;
  assign b_upd[K_RC]  = m_hit & m_act;
  assign a_upd[K_RTP] = c_hit & ~c_write;
  assign b_upd[K_RTP] = m_hit & m_rd;
  assign a_upd[K_WR]  = c_hit & c_write;
  assign b_upd[K_WR]  = m_hit & m_wr;
  assign a_upd[K_RP]  = p_hit;
  assign b_upd[K_RP]  = (m_hit & m_pre) | m_prea;

  // Auto-precharge closes the bank at placement, and this timer holds
  // the following ACT for tRTP or write recovery plus tRP.
  assign a_upd[K_AP]  = c_hit & c_ap;
  assign b_upd[K_AP]  = m_hit & m_ap;

  scd_bank_timer_array #(
      .COUNT (K_N),
      .WIDTHS(K_WIDTHS),
      .A_SRC (K_A_SRC),
      .B_SRC (K_B_SRC),
      .R_SRC (K_R_SRC)
  ) u_timers (
      .clk     (clk),
      .rst_n   (rst_n),
      .src_rem (src_rem),
      .src_mask(src_mask),
      .src_soon(src_soon),
      .a_upd   (a_upd),
      .b_upd   (b_upd),
      .restart (restart),
      .mask    (t_mask),
      .soon    (t_hint)
  );

  // ==========================================================================
  // Legal phases
  // ==========================================================================
  wire [NP-1:0] rcd_mask = t_mask[K_RCD*NP+:NP];
  wire [NP-1:0] rcd_hint = t_hint[K_RCD*NP+:NP];

  assign closed_part = t_mask[K_RC*NP+:NP] & t_mask[K_RP*NP+:NP] & t_mask[K_AP*NP+:NP];
  assign open_part   = t_mask[K_RAS*NP+:NP] & t_mask[K_RTP*NP+:NP] & t_mask[K_WR*NP+:NP];

  assign act_mask    = closed_part & group_act_mask & rank_act_mask;
  assign rd_mask     = rcd_mask & group_rd_mask & rank_rd_mask;
  assign wr_mask     = rcd_mask & group_wr_mask & rank_wr_mask;
  assign pre_mask    = open_part & rank_pre_mask;

  wire [NP-1:0] closed_hint = t_hint[K_RC*NP+:NP] & t_hint[K_RP*NP+:NP] & t_hint[K_AP*NP+:NP];
  wire [NP-1:0] open_hint = t_hint[K_RAS*NP+:NP] & t_hint[K_RTP*NP+:NP] & t_hint[K_WR*NP+:NP];

  // Ready hints for the next clock. They are formed from the timers' own
  // next-clock masks, so a command placed in the previous clock is already
  // in them and only the candidates on show are not.
  assign hint_act = |(allowed & closed_hint & group_act_hint & rank_act_hint);
  assign hint_rd  = |(allowed & rcd_hint & group_rd_hint & rank_rd_hint);
  assign hint_wr  = |(allowed & rcd_hint & group_wr_hint & rank_wr_hint);
  assign hint_pre = |(allowed & open_hint & rank_pre_hint);

endmodule
