// ============================================================================
// scd_bank_group_timers.v : timers and legal phases of one bank group
// ============================================================================
`include "scd_defs.vh"
`include "scd_bank_defs.vh"

module scd_bank_group_timers (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [         `SCD_BSRC_N*16-1:0] src_rem,
    input  wire [`SCD_BSRC_N*`SCD_PHASES-1:0] src_mask,
    input  wire [`SCD_BSRC_N*`SCD_PHASES-1:0] src_soon,
    input  wire [        `SCD_BSRC_RST_N-1:0] restart,
    // commands placed in this group
    input  wire                               a_hit,
    input  wire                               c_hit,
    input  wire                               c_write,
    input  wire                               m_hit,
    input  wire                               m_act,
    input  wire                               m_rd,
    input  wire                               m_wr,
    // legal phases of the current clock and of the next one
    output wire [            `SCD_PHASES-1:0] act_mask,
    output wire [            `SCD_PHASES-1:0] rd_mask,
    output wire [            `SCD_PHASES-1:0] wr_mask,
    output wire [            `SCD_PHASES-1:0] act_hint,
    output wire [            `SCD_PHASES-1:0] rd_hint,
    output wire [            `SCD_PHASES-1:0] wr_hint
);

  localparam NP = `SCD_PHASES;

  // ==========================================================================
  // Timer table
  // ==========================================================================
  localparam G_RRDL = 0;
  localparam G_CCDL = 1;
  localparam G_WTRL = 2;
  localparam G_N = 3;

  // width, scheduler source and maintenance source, last timer first
  localparam [G_N*5-1:0] G_WIDTHS = {5'd10, 5'd8, 5'd8};
  localparam [G_N*`SCD_BSRC_W-1:0] G_A_SRC = {
    `SCD_BSRC_C10_WTRL, `SCD_BSRC_C8_CCDL, `SCD_BSRC_A_RRDL
  };
  localparam [G_N*`SCD_BSRC_W-1:0] G_B_SRC = {
    `SCD_BSRC_M10_WTRL, `SCD_BSRC_M8_CCDL, `SCD_BSRC_M8_RRDL
  };
  localparam [G_N*`SCD_BSRC_W-1:0] G_R_SRC = {`SCD_BSRC_R_WTRL, `SCD_BSRC_R_CCDL, `SCD_BSRC_R_RRDL};

  wire [   G_N-1:0] a_upd;
  wire [   G_N-1:0] b_upd;
  wire [G_N*NP-1:0] t_mask;
  wire [G_N*NP-1:0] t_hint;

  assign a_upd[G_RRDL] = a_hit;
  assign b_upd[G_RRDL] = m_hit & m_act;
  assign a_upd[G_CCDL] = c_hit;
  assign b_upd[G_CCDL] = m_hit & (m_rd | m_wr);
  assign a_upd[G_WTRL] = c_hit & c_write;
  assign b_upd[G_WTRL] = m_hit & m_wr;

  scd_bank_timer_array #(
      .COUNT (G_N),
      .WIDTHS(G_WIDTHS),
      .A_SRC (G_A_SRC),
      .B_SRC (G_B_SRC),
      .R_SRC (G_R_SRC)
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
  assign act_mask = t_mask[G_RRDL*NP+:NP];
  assign rd_mask  = t_mask[G_CCDL*NP+:NP] & t_mask[G_WTRL*NP+:NP];
  assign wr_mask  = t_mask[G_CCDL*NP+:NP];
  assign act_hint = t_hint[G_RRDL*NP+:NP];
  assign rd_hint  = t_hint[G_CCDL*NP+:NP] & t_hint[G_WTRL*NP+:NP];
  assign wr_hint  = t_hint[G_CCDL*NP+:NP];

endmodule
