// ============================================================================
// scd_bank_timing.v : bank, group, rank and bus timers
// ============================================================================
`include "scd_defs.vh"
`include "scd_bank_defs.vh"

module scd_bank_timing #(
    parameter RANKS           = 2,
    parameter BANKS_PER_GROUP = 4,
    parameter RD_RUN          = `SCD_RD_RUN,
    parameter BANKS           = RANKS * `SCD_BANK_GROUPS * BANKS_PER_GROUP,
    parameter BANK_W          = $clog2(BANKS)
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [      `SCD_PHASES-1:0] allowed,
    // derived delays
    input  wire [                  7:0] d_rcd,
    input  wire [                  7:0] d_ras,
    input  wire [                  9:0] d_rc,
    input  wire [                  7:0] d_rtp,
    input  wire [                  7:0] d_rp,
    input  wire [                  7:0] d_rrd_l,
    input  wire [                  7:0] d_rrd_s,
    input  wire [                  7:0] d_faw,
    input  wire [                  7:0] d_ccd_s,
    input  wire [                  7:0] d_ccd_l,
    input  wire [                  7:0] d_rr,
    input  wire [                  7:0] d_ww,
    input  wire [                  7:0] d_rtw,
    input  wire [                  7:0] d_mod,
    input  wire [                  7:0] d_mod_pda,
    input  wire [                  7:0] d_mod_gear,
    input  wire [                  7:0] d_mrd_pda,
    input  wire [                  7:0] d_mrd,
    input  wire [                  7:0] d_cke,
    input  wire [                  7:0] d_ckesr,
    input  wire [                  9:0] d_wr,
    input  wire [                  9:0] d_apr,
    input  wire [                  9:0] d_apw,
    input  wire [                  9:0] d_wtr_l,
    input  wire [                  9:0] d_wtr_s,
    input  wire [                  9:0] d_r2r,
    input  wire [                  9:0] d_w2w,
    input  wire [                  9:0] d_w2r,
    input  wire [                  9:0] d_rdpd,
    input  wire [                  9:0] d_busy_rd,
    input  wire [                  9:0] d_busy_wr,
    input  wire [                 15:0] d_rfc,
    input  wire [                 15:0] d_xs,
    input  wire [                 15:0] d_xsdll,
    input  wire [                 15:0] d_xp,
    input  wire [                 15:0] d_xpr,
    input  wire [                 15:0] d_zqinit,
    input  wire [                 15:0] d_zqcs,
    input  wire [                  9:0] d_rdlat0,
    input  wire [                  9:0] d_rdlat1,
    input  wire [                  9:0] d_run_01,
    input  wire [                  9:0] d_run_10,
    // restarts after a timing load
    input  wire [  `SCD_BSRC_RST_N-1:0] restart,
    input  wire [                  9:0] r_ap,
    input  wire [                  7:0] r_ww,
    input  wire [                  7:0] r_mod,
    input  wire [                  7:0] r_mrd,
    input  wire [                  7:0] r_cke,
    input  wire [                 15:0] r_any,
    // placed maintenance command
    input  wire [      `SCD_PHASES-1:0] m_phase,
    input  wire [       `SCD_CMD_W-1:0] m_cmd,
    input  wire                         m_rank,
    input  wire [           BANK_W-1:0] m_bank,
    input  wire                         m_pda,
    input  wire                         m_xpr,
    // placed scheduler commands
    input  wire [      `SCD_PHASES-1:0] c_phase,
    input  wire                         c_rank,
    input  wire [           BANK_W-1:0] c_bank,
    input  wire                         c_write,
    input  wire                         c_ap,
    input  wire [      `SCD_PHASES-1:0] p_phase,
    input  wire [           BANK_W-1:0] p_bank,
    input  wire [      `SCD_PHASES-1:0] a_phase,
    input  wire                         a_rank,
    input  wire [           BANK_W-1:0] a_bank,
    // read tag records of the data path
    input  wire                         rd_tag_full,
    input  wire                         rd_tag_one,
    // legal phases of the current clock
    output wire [BANKS*`SCD_PHASES-1:0] act_mask,
    output wire [BANKS*`SCD_PHASES-1:0] rd_mask,
    output wire [BANKS*`SCD_PHASES-1:0] wr_mask,
    output wire [BANKS*`SCD_PHASES-1:0] pre_mask,
    output wire [RANKS*`SCD_PHASES-1:0] prea_mask,
    output wire [RANKS*`SCD_PHASES-1:0] ref_mask,
    output wire [RANKS*`SCD_PHASES-1:0] sre_mask,
    output wire [RANKS*`SCD_PHASES-1:0] mrs_mask,
    output wire [RANKS*`SCD_PHASES-1:0] pde_mask,
    output wire [RANKS*`SCD_PHASES-1:0] cke_mask,
    output wire [RANKS*`SCD_PHASES-1:0] bus_wr_mask,
    // ready hints for the next clock
    output wire [            BANKS-1:0] hint_act,
    output wire [            BANKS-1:0] hint_rd,
    output wire [            BANKS-1:0] hint_wr,
    output wire [            BANKS-1:0] hint_pre,
    // ranks with no legal read phase in the current clock
    output wire [            RANKS-1:0] rank_rd_none,
    output reg                          bus_idle
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam GROUPS = RANKS * `SCD_BANK_GROUPS;
  localparam GROUP_W = $clog2(GROUPS);
  localparam GROUP_SHIFT = $clog2(BANKS_PER_GROUP);
  localparam RANK_BANKS = `SCD_BANK_GROUPS * BANKS_PER_GROUP;
  localparam NP = `SCD_PHASES;

  // ==========================================================================
  // Placed commands
  // ==========================================================================
  wire a_placed = |a_phase;
  wire p_placed = |p_phase;
  wire c_placed = |c_phase;
  wire m_placed = |m_phase;

  wire m_act = m_placed & (m_cmd == `SCD_CMD_ACT);
  wire m_rd = m_placed & ((m_cmd == `SCD_CMD_RD) | (m_cmd == `SCD_CMD_RDA));
  wire m_wr = m_placed & ((m_cmd == `SCD_CMD_WR) | (m_cmd == `SCD_CMD_WRA));
  wire m_ap = m_placed & ((m_cmd == `SCD_CMD_RDA) | (m_cmd == `SCD_CMD_WRA));
  wire m_pre = m_placed & (m_cmd == `SCD_CMD_PRE);
  wire m_prea = m_placed & (m_cmd == `SCD_CMD_PREA);
  wire m_ref = m_placed & (m_cmd == `SCD_CMD_REF);
  wire m_mrs = m_placed & (m_cmd == `SCD_CMD_MRS);
  wire m_zqcl = m_placed & (m_cmd == `SCD_CMD_ZQCL);
  wire m_zqcs = m_placed & (m_cmd == `SCD_CMD_ZQCS);
  wire m_sre = m_placed & (m_cmd == `SCD_CMD_SRE);
  wire m_srx = m_placed & (m_cmd == `SCD_CMD_SRX);
  wire m_pde = m_placed & (m_cmd == `SCD_CMD_PDE);
  wire m_pdx = m_placed & (m_cmd == `SCD_CMD_PDX);
  wire m_sync = m_placed & (m_cmd == `SCD_CMD_NOP);
  wire m_bus_wr = m_wr | (m_mrs & m_pda);

  wire c_rd = c_placed & ~c_write;
  wire c_wr = c_placed & c_write;

  wire [BANKS-1:0] one_bank = {{(BANKS - 1) {1'b0}}, 1'b1};
  wire [GROUPS-1:0] one_group = {{(GROUPS - 1) {1'b0}}, 1'b1};
  wire [GROUP_W-1:0] a_group = a_bank[BANK_W-1:GROUP_SHIFT];
  wire [GROUP_W-1:0] c_group = c_bank[BANK_W-1:GROUP_SHIFT];
  wire [GROUP_W-1:0] m_group = m_bank[BANK_W-1:GROUP_SHIFT];

  wire [BANKS-1:0] a_bank_hit = a_placed ? (one_bank << a_bank) : {BANKS{1'b0}};
  wire [BANKS-1:0] p_bank_hit = p_placed ? (one_bank << p_bank) : {BANKS{1'b0}};
  wire [BANKS-1:0] c_bank_hit = c_placed ? (one_bank << c_bank) : {BANKS{1'b0}};
  wire [BANKS-1:0] m_bank_hit = m_placed ? (one_bank << m_bank) : {BANKS{1'b0}};
  wire [GROUPS-1:0] a_group_hit = a_placed ? (one_group << a_group) : {GROUPS{1'b0}};
  wire [GROUPS-1:0] c_group_hit = c_placed ? (one_group << c_group) : {GROUPS{1'b0}};
  wire [GROUPS-1:0] m_group_hit = m_placed ? (one_group << m_group) : {GROUPS{1'b0}};

  // ==========================================================================
  // Load values
  // ==========================================================================
  wire [`SCD_BSRC_N*16-1:0] src_rem;
  wire [`SCD_BSRC_N*`SCD_PHASES-1:0] src_mask;
  wire [`SCD_BSRC_N*`SCD_PHASES-1:0] src_soon;

  // A PDA MRS changes its register only after the burst, so every later
  // command of the rank, another MRS included, waits WL, the burst and
  // tMOD_PDA, which is at least tMRD_PDA (JESD79-4, section Per DRAM
  // Addressability). An MRS waits tMRD too.
  // The gear-down sync pulse holds every command of the rank for
  // tCMD_GEAR, which is tMOD + 4 CK (JESD79-4, Gear-down Mode).
  wire [7:0] mod_delay = m_pda ? d_mod_pda : (m_sync ? d_mod_gear : d_mod);
  wire [7:0] mrd_delay = m_pda ? d_mrd_pda : (m_sync ? d_mod_gear : d_mrd);

  scd_bank_lanes u_lanes (
      .d_rcd    (d_rcd),
      .d_ras    (d_ras),
      .d_rc     (d_rc),
      .d_rtp    (d_rtp),
      .d_rp     (d_rp),
      .d_rrd_l  (d_rrd_l),
      .d_rrd_s  (d_rrd_s),
      .d_faw    (d_faw),
      .d_ccd_s  (d_ccd_s),
      .d_ccd_l  (d_ccd_l),
      .d_rr     (d_rr),
      .d_ww     (d_ww),
      .d_rtw    (d_rtw),
      .d_mod    (mod_delay),
      .d_mrd    (mrd_delay),
      .d_cke    (d_cke),
      .d_ckesr  (d_ckesr),
      .d_wr     (d_wr),
      .d_apr    (d_apr),
      .d_apw    (d_apw),
      .d_wtr_l  (d_wtr_l),
      .d_wtr_s  (d_wtr_s),
      .d_r2r    (d_r2r),
      .d_w2w    (d_w2w),
      .d_w2r    (d_w2r),
      .d_rdpd   (d_rdpd),
      .d_busy_rd(d_busy_rd),
      .d_busy_wr(d_busy_wr),
      .d_rfc    (d_rfc),
      .d_xs     (d_xs),
      .d_xsdll  (d_xsdll),
      .d_xp     (d_xp),
      .d_xpr    (d_xpr),
      .d_zqinit (d_zqinit),
      .d_zqcs   (d_zqcs),
      .r_ap     (r_ap),
      .r_ww     (r_ww),
      .r_mod    (r_mod),
      .r_mrd    (r_mrd),
      .r_cke    (r_cke),
      .r_any    (r_any),
      .a_phase  (a_phase),
      .p_phase  (p_phase),
      .c_phase  (c_phase),
      .c_write  (c_write),
      .m_phase  (m_phase),
      .m_rd     (m_rd),
      .m_wr     (m_wr),
      .m_srx    (m_srx),
      .m_pdx    (m_pdx),
      .m_xpr    (m_xpr),
      .m_zqcl   (m_zqcl),
      .m_zqcs   (m_zqcs),
      .m_sre    (m_sre),
      .src_rem  (src_rem),
      .src_mask (src_mask),
      .src_soon (src_soon)
  );

  // ==========================================================================
  // Bus timers
  // ==========================================================================
  localparam B_BUSYR = 0;
  localparam B_BUSYW = 1;
  localparam B_RTW = 2;
  localparam B_N = 3;

  wire [   B_N-1:0] bus_a_upd;
  wire [   B_N-1:0] bus_b_upd;
  wire [B_N*NP-1:0] bus_mask;
  /* verilator lint_off UNUSEDSIGNAL */  // bus occupancy only feeds bus_idle
  wire [B_N*NP-1:0] bus_hint;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bus_a_upd[B_BUSYR] = c_rd;
  assign bus_b_upd[B_BUSYR] = m_rd;
  assign bus_a_upd[B_BUSYW] = c_wr;
  assign bus_b_upd[B_BUSYW] = m_bus_wr;
  assign bus_a_upd[B_RTW]   = c_rd;
  assign bus_b_upd[B_RTW]   = m_rd;

  scd_bank_timer_array #(
      .COUNT (B_N),
      .WIDTHS({5'd8, 5'd10, 5'd10}),
      .A_SRC ({`SCD_BSRC_C8_RTW, `SCD_BSRC_C10_BUSYW, `SCD_BSRC_C10_BUSYR}),
      .B_SRC ({`SCD_BSRC_M8_RTW, `SCD_BSRC_M10_BUSYW, `SCD_BSRC_M10_BUSYR}),
      .R_SRC ({`SCD_BSRC_R_RTW, `SCD_BSRC_IDLE, `SCD_BSRC_IDLE})
  ) u_bus_timers (
      .clk     (clk),
      .rst_n   (rst_n),
      .src_rem (src_rem),
      .src_mask(src_mask),
      .src_soon(src_soon),
      .a_upd   (bus_a_upd),
      .b_upd   (bus_b_upd),
      .restart (restart),
      .mask    (bus_mask),
      .soon    (bus_hint)
  );

  wire [NP-1:0] rtw_mask = bus_mask[B_RTW*NP+:NP];
  wire [NP-1:0] rtw_hint = bus_hint[B_RTW*NP+:NP];

  // ==========================================================================
  // Read runs
  // ==========================================================================
  wire [RANKS*NP-1:0] run_mask;
  wire [RANKS*NP-1:0] run_hint;

  scd_bank_run #(
      .RANKS (RANKS),
      .RD_RUN(RD_RUN)
  ) u_run (
      .clk        (clk),
      .rst_n      (rst_n),
      .d_rdlat0   (d_rdlat0),
      .d_rdlat1   (d_rdlat1),
      .d_run_01   (d_run_01),
      .d_run_10   (d_run_10),
      .c_phase    (c_phase),
      .c_rank     (c_rank),
      .c_write    (c_write),
      .m_phase    (m_phase),
      .m_rank     (m_rank),
      .m_rd       (m_rd),
      .rd_tag_full(rd_tag_full),
      .rd_tag_one (rd_tag_one),
      .run_mask   (run_mask),
      .run_hint   (run_hint)
  );

  // ==========================================================================
  // Rank timers
  // ==========================================================================
  wire [RANKS*NP-1:0] rank_act_mask;
  wire [RANKS*NP-1:0] rank_rd_mask;
  wire [RANKS*NP-1:0] rank_wr_mask;
  wire [RANKS*NP-1:0] rank_pre_mask;
  wire [RANKS*NP-1:0] rank_mrs_mask;
  wire [RANKS*NP-1:0] rank_act_hint;
  wire [RANKS*NP-1:0] rank_rd_hint;
  wire [RANKS*NP-1:0] rank_wr_hint;
  wire [RANKS*NP-1:0] rank_pre_hint;

  genvar r;
  generate
    for (r = 0; r < RANKS; r = r + 1) begin : g_rank
      scd_bank_rank_timers #(
          .RANK(r)
      ) u_rank (
          .clk        (clk),
          .rst_n      (rst_n),
          .src_rem    (src_rem),
          .src_mask   (src_mask),
          .src_soon   (src_soon),
          .restart    (restart),
          .a_placed   (a_placed),
          .a_rank     (a_rank),
          .c_placed   (c_placed),
          .c_rank     (c_rank),
          .c_write    (c_write),
          .m_placed   (m_placed),
          .m_rank     (m_rank),
          .m_act      (m_act),
          .m_rd       (m_rd),
          .m_bus_wr   (m_bus_wr),
          .m_mrs      (m_mrs),
          .m_sync     (m_sync),
          .m_ref      (m_ref),
          .m_zqcl     (m_zqcl),
          .m_zqcs     (m_zqcs),
          .m_pde      (m_pde),
          .m_pdx      (m_pdx),
          .m_sre      (m_sre),
          .m_srx      (m_srx),
          .rtw_mask   (rtw_mask),
          .rtw_hint   (rtw_hint),
          .run_mask   (run_mask[r*NP+:NP]),
          .run_hint   (run_hint[r*NP+:NP]),
          .act_mask   (rank_act_mask[r*NP+:NP]),
          .rd_mask    (rank_rd_mask[r*NP+:NP]),
          .wr_mask    (rank_wr_mask[r*NP+:NP]),
          .pre_mask   (rank_pre_mask[r*NP+:NP]),
          .mrs_mask   (rank_mrs_mask[r*NP+:NP]),
          .pde_mask   (pde_mask[r*NP+:NP]),
          .cke_mask   (cke_mask[r*NP+:NP]),
          .bus_wr_mask(bus_wr_mask[r*NP+:NP]),
          .act_hint   (rank_act_hint[r*NP+:NP]),
          .rd_hint    (rank_rd_hint[r*NP+:NP]),
          .wr_hint    (rank_wr_hint[r*NP+:NP]),
          .pre_hint   (rank_pre_hint[r*NP+:NP])
      );
    end
  endgenerate

  // ==========================================================================
  // Bank group timers
  // ==========================================================================
  wire [GROUPS*NP-1:0] group_act_mask;
  wire [GROUPS*NP-1:0] group_rd_mask;
  wire [GROUPS*NP-1:0] group_wr_mask;
  wire [GROUPS*NP-1:0] group_act_hint;
  wire [GROUPS*NP-1:0] group_rd_hint;
  wire [GROUPS*NP-1:0] group_wr_hint;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      scd_bank_group_timers u_group (
          .clk     (clk),
          .rst_n   (rst_n),
          .src_rem (src_rem),
          .src_mask(src_mask),
          .src_soon(src_soon),
          .restart (restart),
          .a_hit   (a_group_hit[g]),
          .c_hit   (c_group_hit[g]),
          .c_write (c_write),
          .m_hit   (m_group_hit[g]),
          .m_act   (m_act),
          .m_rd    (m_rd),
          .m_wr    (m_wr),
          .act_mask(group_act_mask[g*NP+:NP]),
          .rd_mask (group_rd_mask[g*NP+:NP]),
          .wr_mask (group_wr_mask[g*NP+:NP]),
          .act_hint(group_act_hint[g*NP+:NP]),
          .rd_hint (group_rd_hint[g*NP+:NP]),
          .wr_hint (group_wr_hint[g*NP+:NP])
      );
    end
  endgenerate

  // ==========================================================================
  // Bank timers
  // ==========================================================================
  wire [BANKS*NP-1:0] closed_part;
  wire [BANKS*NP-1:0] open_part;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam RANK = b / RANK_BANKS;
      localparam GROUP = b / BANKS_PER_GROUP;
      localparam [0:0] RB = (RANK != 0);

      scd_bank_bank_timers u_bank (
          .clk           (clk),
          .rst_n         (rst_n),
          .allowed       (allowed),
          .src_rem       (src_rem),
          .src_mask      (src_mask),
          .src_soon      (src_soon),
          .restart       (restart),
          .a_hit         (a_bank_hit[b]),
          .p_hit         (p_bank_hit[b]),
          .c_hit         (c_bank_hit[b]),
          .c_write       (c_write),
          .c_ap          (c_ap),
          .m_hit         (m_bank_hit[b]),
          .m_act         (m_act),
          .m_rd          (m_rd),
          .m_wr          (m_wr),
          .m_ap          (m_ap),
          .m_pre         (m_pre),
          .m_prea        (m_prea & (m_rank == RB)),
          .group_act_mask(group_act_mask[GROUP*NP+:NP]),
          .group_rd_mask (group_rd_mask[GROUP*NP+:NP]),
          .group_wr_mask (group_wr_mask[GROUP*NP+:NP]),
          .group_act_hint(group_act_hint[GROUP*NP+:NP]),
          .group_rd_hint (group_rd_hint[GROUP*NP+:NP]),
          .group_wr_hint (group_wr_hint[GROUP*NP+:NP]),
          .rank_act_mask (rank_act_mask[RANK*NP+:NP]),
          .rank_rd_mask  (rank_rd_mask[RANK*NP+:NP]),
          .rank_wr_mask  (rank_wr_mask[RANK*NP+:NP]),
          .rank_pre_mask (rank_pre_mask[RANK*NP+:NP]),
          .rank_act_hint (rank_act_hint[RANK*NP+:NP]),
          .rank_rd_hint  (rank_rd_hint[RANK*NP+:NP]),
          .rank_wr_hint  (rank_wr_hint[RANK*NP+:NP]),
          .rank_pre_hint (rank_pre_hint[RANK*NP+:NP]),
          .act_mask      (act_mask[b*NP+:NP]),
          .rd_mask       (rd_mask[b*NP+:NP]),
          .wr_mask       (wr_mask[b*NP+:NP]),
          .pre_mask      (pre_mask[b*NP+:NP]),
          .closed_part   (closed_part[b*NP+:NP]),
          .open_part     (open_part[b*NP+:NP]),
          .hint_act      (hint_act[b]),
          .hint_rd       (hint_rd[b]),
          .hint_wr       (hint_wr[b]),
          .hint_pre      (hint_pre[b])
      );
    end
  endgenerate

  // ==========================================================================
  // Rank-wide legal phases
  // ==========================================================================
  generate
    for (r = 0; r < RANKS; r = r + 1) begin : g_rank_mask
      reg [NP-1:0] closed_and;
      reg [NP-1:0] open_and;
      integer k;

      always @(*) begin
        closed_and = {NP{1'b1}};
        open_and   = {NP{1'b1}};
        for (k = 0; k < RANK_BANKS; k = k + 1) begin
          closed_and = closed_and & closed_part[(r*RANK_BANKS+k)*NP+:NP];
          open_and   = open_and & open_part[(r*RANK_BANKS+k)*NP+:NP];
        end
      end

      assign prea_mask[r*NP+:NP] = open_and & rank_pre_mask[r*NP+:NP];
      assign ref_mask[r*NP+:NP]  = closed_and & rank_pre_mask[r*NP+:NP];
      assign sre_mask[r*NP+:NP]  = closed_and & pde_mask[r*NP+:NP];
      assign mrs_mask[r*NP+:NP]  = closed_and & rank_mrs_mask[r*NP+:NP];
      assign rank_rd_none[r]     = ~|(allowed & rank_rd_mask[r*NP+:NP]);
    end
  endgenerate

  // ==========================================================================
  // Data bus idle
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      bus_idle <= 1'b1;
    end else begin
      bus_idle <= bus_mask[B_BUSYR*NP] & bus_mask[B_BUSYW*NP] & ~c_placed & ~m_rd & ~m_bus_wr;
    end
  end

endmodule
