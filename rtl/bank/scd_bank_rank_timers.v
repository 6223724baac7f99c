// ============================================================================
// scd_bank_rank_timers.v : timers and legal phases of one rank
// ============================================================================
`include "scd_defs.vh"
`include "scd_bank_defs.vh"

module scd_bank_rank_timers #(
    parameter RANK = 0
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [         `SCD_BSRC_N*16-1:0] src_rem,
    input  wire [`SCD_BSRC_N*`SCD_PHASES-1:0] src_mask,
    input  wire [`SCD_BSRC_N*`SCD_PHASES-1:0] src_soon,
    input  wire [        `SCD_BSRC_RST_N-1:0] restart,
    // placed commands
    input  wire                               a_placed,
    input  wire                               a_rank,
    input  wire                               c_placed,
    input  wire                               c_rank,
    input  wire                               c_write,
    input  wire                               m_placed,
    input  wire                               m_rank,
    input  wire                               m_act,
    input  wire                               m_rd,
    input  wire                               m_bus_wr,
    input  wire                               m_mrs,
    input  wire                               m_sync,
    input  wire                               m_ref,
    input  wire                               m_zqcl,
    input  wire                               m_zqcs,
    input  wire                               m_pde,
    input  wire                               m_pdx,
    input  wire                               m_sre,
    input  wire                               m_srx,
    // bus read to write
    input  wire [            `SCD_PHASES-1:0] rtw_mask,
    input  wire [            `SCD_PHASES-1:0] rtw_hint,
    // wait after a full read run
    input  wire [            `SCD_PHASES-1:0] run_mask,
    input  wire [            `SCD_PHASES-1:0] run_hint,
    // legal phases of the current clock
    output wire [            `SCD_PHASES-1:0] act_mask,
    output wire [            `SCD_PHASES-1:0] rd_mask,
    output wire [            `SCD_PHASES-1:0] wr_mask,
    output wire [            `SCD_PHASES-1:0] pre_mask,
    output wire [            `SCD_PHASES-1:0] mrs_mask,
    output wire [            `SCD_PHASES-1:0] pde_mask,
    output wire [            `SCD_PHASES-1:0] cke_mask,
    output wire [            `SCD_PHASES-1:0] bus_wr_mask,
    // legal phases of the next clock
    output wire [            `SCD_PHASES-1:0] act_hint,
    output wire [            `SCD_PHASES-1:0] rd_hint,
    output wire [            `SCD_PHASES-1:0] wr_hint,
    output wire [            `SCD_PHASES-1:0] pre_hint
);

  localparam NP = `SCD_PHASES;
  localparam [0:0] RB = RANK;

  // ==========================================================================
  // Timer table
  // ==========================================================================
  localparam R_RRDS = 0;
  localparam R_RR = 1;
  localparam R_WW = 2;
  localparam R_WTRS = 3;
  localparam R_R2R = 4;
  localparam R_W2W = 5;
  localparam R_W2R = 6;
  localparam R_ANY = 7;
  localparam R_MOD = 8;
  localparam R_MRD = 9;
  localparam R_DLL = 10;
  localparam R_CKEP = 11;
  localparam R_RDPD = 12;
  localparam R_WRPD = 13;
  localparam R_N = 14;

  // width, scheduler source and maintenance source, last timer first
  localparam [R_N*5-1:0] R_WIDTHS = {
    5'd10, 5'd10, 5'd8, 5'd16, 5'd8, 5'd8, 5'd16, 5'd10, 5'd10, 5'd10, 5'd10, 5'd8, 5'd8, 5'd8
  };
  localparam [R_N*`SCD_BSRC_W-1:0] R_A_SRC = {
    `SCD_BSRC_C10_WR,
    `SCD_BSRC_C10_RDPD,
    `SCD_BSRC_IDLE,
    `SCD_BSRC_IDLE,
    `SCD_BSRC_IDLE,
    `SCD_BSRC_IDLE,
    `SCD_BSRC_IDLE,
    `SCD_BSRC_C10_W2R,
    `SCD_BSRC_C10_W2W,
    `SCD_BSRC_C10_R2R,
    `SCD_BSRC_C10_WTRS,
    `SCD_BSRC_C8_WW,
    `SCD_BSRC_C8_RR,
    `SCD_BSRC_A_RRDS
  };
  localparam [R_N*`SCD_BSRC_W-1:0] R_B_SRC = {
    `SCD_BSRC_M10_WR,
    `SCD_BSRC_M10_RDPD,
    `SCD_BSRC_M_CKE,
    `SCD_BSRC_M16_XSDLL,
    `SCD_BSRC_M8_MRD,
    `SCD_BSRC_M8_MOD,
    `SCD_BSRC_M_ANY,
    `SCD_BSRC_M10_W2R,
    `SCD_BSRC_M10_W2W,
    `SCD_BSRC_M10_R2R,
    `SCD_BSRC_M10_WTRS,
    `SCD_BSRC_M_WW,
    `SCD_BSRC_M8_RR,
    `SCD_BSRC_M8_RRDS
  };
  localparam [R_N*`SCD_BSRC_W-1:0] R_R_SRC = {
    `SCD_BSRC_R_WR,
    `SCD_BSRC_R_RDPD,
    `SCD_BSRC_R_CKE,
    `SCD_BSRC_R_DLL,
    `SCD_BSRC_R_MRD,
    `SCD_BSRC_R_MOD,
    `SCD_BSRC_R_ANY,
    `SCD_BSRC_R_W2R,
    `SCD_BSRC_R_W2W,
    `SCD_BSRC_R_R2R,
    `SCD_BSRC_R_WTRS,
    `SCD_BSRC_R_WW,
    `SCD_BSRC_R_RR,
    `SCD_BSRC_R_RRDS
  };

  // ==========================================================================
  // Updates
  // ==========================================================================
  wire              a_hit = a_placed & (a_rank == RB);
  wire              c_hit = c_placed & (c_rank == RB);
  wire              m_hit = m_placed & (m_rank == RB);
  wire              c_other = c_placed & (c_rank != RB);
  wire              m_other = m_placed & (m_rank != RB);

  wire [   R_N-1:0] a_upd;
  wire [   R_N-1:0] b_upd;
  wire [R_N*NP-1:0] t_mask;
  /* verilator lint_off UNUSEDSIGNAL */  // MRS and power timers have no scheduler hint
  wire [R_N*NP-1:0] t_hint;
  /* verilator lint_on UNUSEDSIGNAL */

  assign a_upd[R_RRDS] = a_hit;
  assign b_upd[R_RRDS] = m_hit & m_act;
  assign a_upd[R_RR]   = c_hit & ~c_write;
  assign b_upd[R_RR]   = m_hit & m_rd;
  assign a_upd[R_WW]   = c_hit;
  assign b_upd[R_WW]   = m_hit & (m_bus_wr | m_rd);
  assign a_upd[R_WTRS] = c_hit & c_write;
  assign b_upd[R_WTRS] = m_hit & m_bus_wr;

  // rank switches
  assign a_upd[R_R2R]  = c_other & ~c_write;
  assign b_upd[R_R2R]  = m_other & m_rd;
  assign a_upd[R_W2W]  = c_other & c_write;
  assign b_upd[R_W2W]  = m_other & m_bus_wr;
  assign a_upd[R_W2R]  = c_other & c_write;
  assign b_upd[R_W2R]  = m_other & m_bus_wr;

  // maintenance only
  assign a_upd[R_ANY]  = 1'b0;
  assign b_upd[R_ANY]  = m_hit & (m_ref | m_srx | m_pdx | m_zqcl | m_zqcs);
  assign a_upd[R_MOD]  = 1'b0;
  assign b_upd[R_MOD]  = m_hit & (m_mrs | m_sync);
  assign a_upd[R_MRD]  = 1'b0;
  assign b_upd[R_MRD]  = m_hit & (m_mrs | m_sync);
  assign a_upd[R_DLL]  = 1'b0;
  assign b_upd[R_DLL]  = m_hit & (m_srx | m_sync);
  assign a_upd[R_CKEP] = 1'b0;
  assign b_upd[R_CKEP] = m_hit & (m_pde | m_pdx | m_sre | m_srx);

  // bursts before power-down
  assign a_upd[R_RDPD] = c_hit & ~c_write;
  assign b_upd[R_RDPD] = m_hit & m_rd;
  assign a_upd[R_WRPD] = c_hit & c_write;
  assign b_upd[R_WRPD] = m_hit & m_bus_wr;

  scd_bank_timer_array #(
      .COUNT (R_N),
      .WIDTHS(R_WIDTHS),
      .A_SRC (R_A_SRC),
      .B_SRC (R_B_SRC),
      .R_SRC (R_R_SRC)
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
  // Four-deep activate history
  // ==========================================================================
  // The next ACT waits for the oldest entry.
  reg  [     1:0] faw_ptr_reg;
  wire            act_hit = a_hit | (m_hit & m_act);
  wire [     3:0] faw_a_upd;
  wire [     3:0] faw_b_upd;
  wire [4*NP-1:0] faw_ring_mask;
  wire [4*NP-1:0] faw_ring_hint;

  genvar i;
  generate
    for (i = 0; i < 4; i = i + 1) begin : g_faw
      assign faw_a_upd[i] = a_hit & (faw_ptr_reg == i);
      assign faw_b_upd[i] = m_hit & m_act & (faw_ptr_reg == i);
    end
  endgenerate

  scd_bank_timer_array #(
      .COUNT (4),
      .WIDTHS({4{5'd8}}),
      .A_SRC ({4{`SCD_BSRC_A_FAW}}),
      .B_SRC ({4{`SCD_BSRC_M8_FAW}}),
      .R_SRC ({4{`SCD_BSRC_R_FAW}})
  ) u_faw (
      .clk     (clk),
      .rst_n   (rst_n),
      .src_rem (src_rem),
      .src_mask(src_mask),
      .src_soon(src_soon),
      .a_upd   (faw_a_upd),
      .b_upd   (faw_b_upd),
      .restart (restart),
      .mask    (faw_ring_mask),
      .soon    (faw_ring_hint)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      faw_ptr_reg <= 2'd0;
    end else begin
      faw_ptr_reg <= faw_ptr_reg + {1'b0, act_hit};
    end
  end

  wire [NP-1:0] faw_mask = faw_ring_mask[faw_ptr_reg*NP+:NP];
  wire [NP-1:0] faw_hint = faw_ring_hint[faw_ptr_reg*NP+:NP];

  // ==========================================================================
  // Legal phases
  // ==========================================================================
  wire [NP-1:0] any_mask = t_mask[R_ANY*NP+:NP];
  wire [NP-1:0] mod_mask = t_mask[R_MOD*NP+:NP];
  wire [NP-1:0] ckep_mask = t_mask[R_CKEP*NP+:NP];
  wire [NP-1:0] any_hint = t_hint[R_ANY*NP+:NP];
  wire [NP-1:0] mod_hint = t_hint[R_MOD*NP+:NP];
  wire [NP-1:0] rr_hint = t_hint[R_RR*NP+:NP];
  wire [NP-1:0] wtr_s_hint = t_hint[R_WTRS*NP+:NP];
  wire [NP-1:0] r2r_hint = t_hint[R_R2R*NP+:NP];
  wire [NP-1:0] w2r_hint = t_hint[R_W2R*NP+:NP];

  assign act_mask = t_mask[R_RRDS*NP+:NP] & faw_mask & any_mask & mod_mask;
  assign rd_mask = t_mask[R_RR*NP+:NP] & t_mask[R_WTRS*NP+:NP] & t_mask[R_R2R*NP+:NP]
      & t_mask[R_W2R*NP+:NP] & any_mask & mod_mask & t_mask[R_DLL*NP+:NP] & run_mask;
  assign wr_mask = t_mask[R_WW*NP+:NP] & t_mask[R_W2W*NP+:NP] & rtw_mask & any_mask & mod_mask;
  assign pre_mask = any_mask & mod_mask;
  assign mrs_mask = any_mask & t_mask[R_MRD*NP+:NP];
  assign pde_mask = any_mask & mod_mask & ckep_mask & t_mask[R_RDPD*NP+:NP] & t_mask[R_WRPD*NP+:NP];
  assign cke_mask = ckep_mask;
  assign bus_wr_mask = t_mask[R_WW*NP+:NP] & t_mask[R_W2W*NP+:NP] & rtw_mask;

  assign act_hint = t_hint[R_RRDS*NP+:NP] & faw_hint & any_hint & mod_hint;
  assign rd_hint = rr_hint & wtr_s_hint
      & r2r_hint & w2r_hint & any_hint
      & mod_hint & t_hint[R_DLL*NP+:NP] & run_hint;
  assign wr_hint = t_hint[R_WW*NP+:NP] & t_hint[R_W2W*NP+:NP] & rtw_hint & any_hint & mod_hint;
  assign pre_hint = any_hint & mod_hint;

endmodule
