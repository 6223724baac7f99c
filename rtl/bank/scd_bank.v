// ============================================================================
// scd_bank.v : bank timing and command placement
// ============================================================================
`include "scd_defs.vh"
`include "scd_bank_defs.vh"

module scd_bank #(
    parameter RANKS           = 2,
    parameter BANKS_PER_GROUP = 4,
    parameter WCRC_EN         = 1,
    parameter RD_RUN          = `SCD_RD_RUN
) (
    input  wire                                                         clk,
    input  wire                                                         rst_n,
    input  wire [                                   `SCD_CFG_TIM_W-1:0] cfg_tim,
    input  wire [                                      `SCD_FEAT_W-1:0] cfg_feat,
    input  wire [                                                  7:0] cfg_par_win,
    input  wire [                                                  7:0] cfg_rdlat_r0,
    input  wire [                                                  7:0] cfg_rdlat_r1,
    // scheduler column candidate
    input  wire                                                         s_cas_valid,
    input  wire                                                         s_cas_write,
    input  wire [                                       `SCD_TAG_W-1:0] s_cas_tag,
    input  wire                                                         s_cas_rank,
    input  wire [                                        `SCD_BG_W-1:0] s_cas_bg,
    input  wire [                                        `SCD_BA_W-1:0] s_cas_ba,
    input  wire [                                       `SCD_COL_W-1:0] s_cas_col,
    input  wire                                                         s_cas_ap,
    output wire                                                         cas_accept,
    // scheduler activate candidate
    input  wire                                                         s_act_valid,
    input  wire                                                         s_act_rank,
    input  wire [                                        `SCD_BG_W-1:0] s_act_bg,
    input  wire [                                        `SCD_BA_W-1:0] s_act_ba,
    input  wire [                                       `SCD_ROW_W-1:0] s_act_row,
    output wire                                                         act_accept,
    // scheduler precharge candidate
    input  wire                                                         s_pre_valid,
    input  wire                                                         s_pre_rank,
    input  wire [                                        `SCD_BG_W-1:0] s_pre_bg,
    input  wire [                                        `SCD_BA_W-1:0] s_pre_ba,
    output wire                                                         pre_accept,
    // maintenance requests
    input  wire [                                    `SCD_MNT_SRCS-1:0] mnt_valid,
    input  wire [                         `SCD_MNT_SRCS*`SCD_CMD_W-1:0] mnt_cmd,
    input  wire [                                    `SCD_MNT_SRCS-1:0] mnt_rank,
    input  wire [                          `SCD_MNT_SRCS*`SCD_BG_W-1:0] mnt_bg,
    input  wire [                          `SCD_MNT_SRCS*`SCD_BA_W-1:0] mnt_ba,
    input  wire [                   `SCD_MNT_SRCS*`SCD_DRAM_ADDR_W-1:0] mnt_addr,
    input  wire [                         `SCD_MNT_SRCS*`SCD_TAG_W-1:0] mnt_tag,
    output wire [                                    `SCD_MNT_SRCS-1:0] mnt_ready,
    input  wire                                                         mnt_ref_urgent,
    // holds
    input  wire                                                         dram_reset_n,
    input  wire                                                         dfi_hold,
    input  wire                                                         rd_tag_full,
    input  wire                                                         rd_tag_one,
    // bank state for the scheduler
    output wire [           RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP-1:0] bank_open,
    output wire [RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP*`SCD_ROW_W-1:0] bank_row,
    output wire [           RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP-1:0] bank_rd_ok,
    output wire [           RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP-1:0] bank_wr_ok,
    output wire [           RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP-1:0] bank_act_ok,
    output wire [           RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP-1:0] bank_pre_ok,
    output wire [                                            RANKS-1:0] rank_rd_none,
    // slot bus
    output wire [                                      `SCD_PHASES-1:0] m_slot_valid,
    output wire [                           `SCD_PHASES*`SCD_CMD_W-1:0] m_slot_cmd,
    output wire [                                      `SCD_PHASES-1:0] m_slot_rank,
    output wire [                            `SCD_PHASES*`SCD_BG_W-1:0] m_slot_bg,
    output wire [                            `SCD_PHASES*`SCD_BA_W-1:0] m_slot_ba,
    output wire [                     `SCD_PHASES*`SCD_DRAM_ADDR_W-1:0] m_slot_addr,
    output wire [                           `SCD_PHASES*`SCD_SRC_W-1:0] m_slot_src,
    output wire [                           `SCD_PHASES*`SCD_TAG_W-1:0] m_slot_tag,
    output wire [                                `SCD_PHASES*RANKS-1:0] m_slot_cke,
    output wire                                                         m_slot_reset_n,
    output wire                                                         bus_idle,
    output wire                                                         timers_idle,
    // rank modes for the mode-register sources
    output wire [                                            RANKS-1:0] rank_mpr,
    output wire [                                            RANKS-1:0] rank_wlev,
    output wire [                                            RANKS-1:0] rank_pda,
    // ranks back in 1N mode after self-refresh, for the gear-down entry
    output wire [                                            RANKS-1:0] rank_gear_wait
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam BANKS = RANKS * `SCD_BANK_GROUPS * BANKS_PER_GROUP;
  localparam BANK_W = $clog2(BANKS);
  localparam RANK_BANKS = `SCD_BANK_GROUPS * BANKS_PER_GROUP;
  localparam NP = `SCD_PHASES;

  // Gear-down starts commands on phases 0 and 2 only, so the DFI unit can
  // hold each one for two CK. Commands to a rank still in 1N mode keep the
  // same grid, which puts its sync pulse an even number of CK after its
  // gear-down MRS.
  localparam [NP-1:0] PHASES_1N = 4'b1111;
  localparam [NP-1:0] PHASES_2N = 4'b0101;
  localparam [NP-1:0] PHASES_FIRST = 4'b0011;

  wire    [NP-1:0] allowed = cfg_feat[`SCD_FEAT_GEAR_DOWN] ? PHASES_2N : PHASES_1N;

  // The sync pulse goes on phase 0 after a clock whose second half held no
  // command, so that the command bus shows a NOP for tGEAR_setup (2 CK)
  // before it (JESD79-4, Gear-down Mode).
  wire    [NP-1:0] sync_allowed = {{(NP - 1) {1'b0}}, ~|m_slot_valid[NP-1:NP/2]};
  reg              sync_pending;
  integer          source;

  always @(*) begin
    sync_pending = 1'b0;
    for (source = 0; source < `SCD_MNT_SRCS; source = source + 1) begin
      if (mnt_valid[source] && !mnt_ready[source] &&
          (mnt_cmd[source*`SCD_CMD_W+:`SCD_CMD_W] == `SCD_CMD_NOP)) begin
        sync_pending = 1'b1;
      end
    end
  end

  // Placement phases of the next clock within the grid. A sync pulse that
  // waited a clock keeps the second half of the next clock free, and nothing
  // is placed while the timers restart after a timing load.
  wire          load_hold;
  reg  [NP-1:0] place_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      place_mask_reg <= PHASES_1N;
    end else begin
      place_mask_reg <= (sync_pending ? PHASES_FIRST : PHASES_1N) & {NP{~load_hold}};
    end
  end

  wire [NP-1:0] place_allowed = allowed & place_mask_reg;

  // ==========================================================================
  // Derived delays
  // ==========================================================================
  wire [7:0] d_rcd;
  wire [7:0] d_ras;
  wire [9:0] d_rc;
  wire [7:0] d_rtp;
  wire [7:0] d_rp;
  wire [7:0] d_rrd_l;
  wire [7:0] d_rrd_s;
  wire [7:0] d_faw;
  wire [7:0] d_ccd_s;
  wire [7:0] d_ccd_l;
  wire [7:0] d_rr;
  wire [7:0] d_ww;
  wire [7:0] d_rtw;
  wire [7:0] d_mod;
  wire [7:0] d_mod_pda;
  wire [7:0] d_mod_gear;
  wire [7:0] d_mrd_pda;
  wire [7:0] d_mrd;
  wire [7:0] d_cke;
  wire [7:0] d_ckesr;
  wire [9:0] d_wr;
  wire [9:0] d_apr;
  wire [9:0] d_apw;
  wire [9:0] d_wtr_l;
  wire [9:0] d_wtr_s;
  wire [9:0] d_r2r;
  wire [9:0] d_w2w;
  wire [9:0] d_w2r;
  wire [9:0] d_rdpd;
  wire [9:0] d_busy_rd;
  wire [9:0] d_busy_wr;
  wire [15:0] d_rfc;
  wire [15:0] d_xs;
  wire [15:0] d_xsdll;
  wire [15:0] d_xp;
  wire [15:0] d_xpr;
  wire [15:0] d_zqinit;
  wire [15:0] d_zqcs;
  wire [9:0] d_rdlat0;
  wire [9:0] d_rdlat1;
  wire [9:0] d_run_01;
  wire [9:0] d_run_10;
  wire [`SCD_BSRC_RST_N-1:0] restart;
  wire [9:0] r_ap;
  wire [7:0] r_ww;
  wire [7:0] r_mod;
  wire [7:0] r_mrd;
  wire [7:0] r_cke;
  wire [15:0] r_any;

  // A timing load after the first issued command restarts the timers of
  // every raised delay.
  reg issued_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg <= 1'b0;
    end else if (|m_slot_valid) begin
      issued_reg <= 1'b1;
    end
  end

  scd_bank_cfg #(
      .WCRC_EN(WCRC_EN)
  ) u_cfg (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_tim     (cfg_tim),
      .cfg_feat    (cfg_feat),
      .cfg_rdlat_r0(cfg_rdlat_r0),
      .cfg_rdlat_r1(cfg_rdlat_r1),
      .issued      (issued_reg),
      .d_rcd       (d_rcd),
      .d_ras       (d_ras),
      .d_rc        (d_rc),
      .d_rtp       (d_rtp),
      .d_rp        (d_rp),
      .d_rrd_l     (d_rrd_l),
      .d_rrd_s     (d_rrd_s),
      .d_faw       (d_faw),
      .d_ccd_s     (d_ccd_s),
      .d_ccd_l     (d_ccd_l),
      .d_rr        (d_rr),
      .d_ww        (d_ww),
      .d_rtw       (d_rtw),
      .d_mod       (d_mod),
      .d_mod_pda   (d_mod_pda),
      .d_mod_gear  (d_mod_gear),
      .d_mrd_pda   (d_mrd_pda),
      .d_mrd       (d_mrd),
      .d_cke       (d_cke),
      .d_ckesr     (d_ckesr),
      .d_wr        (d_wr),
      .d_apr       (d_apr),
      .d_apw       (d_apw),
      .d_wtr_l     (d_wtr_l),
      .d_wtr_s     (d_wtr_s),
      .d_r2r       (d_r2r),
      .d_w2w       (d_w2w),
      .d_w2r       (d_w2r),
      .d_rdpd      (d_rdpd),
      .d_busy_rd   (d_busy_rd),
      .d_busy_wr   (d_busy_wr),
      .d_rdlat0    (d_rdlat0),
      .d_rdlat1    (d_rdlat1),
      .d_run_01    (d_run_01),
      .d_run_10    (d_run_10),
      .d_rfc       (d_rfc),
      .d_xs        (d_xs),
      .d_xsdll     (d_xsdll),
      .d_xp        (d_xp),
      .d_xpr       (d_xpr),
      .d_zqinit    (d_zqinit),
      .d_zqcs      (d_zqcs),
      .restart     (restart),
      .r_ap        (r_ap),
      .r_ww        (r_ww),
      .r_mod       (r_mod),
      .r_mrd       (r_mrd),
      .r_cke       (r_cke),
      .r_any       (r_any),
      .load_hold   (load_hold)
  );

  // ==========================================================================
  // State
  // ==========================================================================
  wire [           RANKS-1:0] rank_cke;
  wire [           RANKS-1:0] rank_sr;
  wire [           RANKS-1:0] rank_xpr;
  wire [           RANKS-1:0] rank_normal;
  wire [         RANKS*3-1:0] rank_owner;
  wire [           RANKS-1:0] rank_act_hold;

  // placed commands
  wire [              NP-1:0] m_phase;
  wire [      `SCD_CMD_W-1:0] m_cmd;
  wire                        m_rank;
  wire [          BANK_W-1:0] m_bank;
  wire [       `SCD_BG_W-1:0] m_bg;
  wire [       `SCD_BA_W-1:0] m_ba;
  wire [`SCD_DRAM_ADDR_W-1:0] m_addr;
  wire [      `SCD_TAG_W-1:0] m_tag;
  wire [                 2:0] m_source;
  wire                        m_pda;
  wire [              NP-1:0] c_phase;
  wire [          BANK_W-1:0] c_bank;
  wire [              NP-1:0] p_phase;
  wire [          BANK_W-1:0] p_bank;
  wire [              NP-1:0] a_phase;
  wire [          BANK_W-1:0] a_bank;

  // legal phases
  wire [        BANKS*NP-1:0] act_mask;
  wire [        BANKS*NP-1:0] rd_mask;
  wire [        BANKS*NP-1:0] wr_mask;
  wire [        BANKS*NP-1:0] pre_mask;
  wire [        RANKS*NP-1:0] prea_mask;
  wire [        RANKS*NP-1:0] ref_mask;
  wire [        RANKS*NP-1:0] sre_mask;
  wire [        RANKS*NP-1:0] mrs_mask;
  wire [        RANKS*NP-1:0] pde_mask;
  wire [        RANKS*NP-1:0] cke_mask;
  wire [        RANKS*NP-1:0] bus_wr_mask;

  // activate hints before the hold after a mode change
  wire [           BANKS-1:0] act_ok_timed;

  // The first PDX after a DRAM reset waits tXPR.
  wire                        m_xpr = rank_xpr[m_rank];

  scd_bank_state #(
      .RANKS          (RANKS),
      .BANKS_PER_GROUP(BANKS_PER_GROUP)
  ) u_state (
      .clk           (clk),
      .rst_n         (rst_n),
      .dram_reset_n  (dram_reset_n),
      .par_on        (cfg_feat[`SCD_FEAT_CAPAR]),
      .gear_on       (cfg_feat[`SCD_FEAT_GEAR_DOWN]),
      .par_win       (cfg_par_win),
      .m_phase       (m_phase),
      .m_cmd         (m_cmd),
      .m_rank        (m_rank),
      .m_bank        (m_bank),
      .m_mr          ({m_bg[0], m_ba}),
      .m_addr        (m_addr),
      .m_source      (m_source),
      .c_phase       (c_phase),
      .c_bank        (c_bank),
      .c_ap          (s_cas_ap),
      .p_phase       (p_phase),
      .p_bank        (p_bank),
      .a_phase       (a_phase),
      .a_bank        (a_bank),
      .a_row         (s_act_row),
      .bank_open     (bank_open),
      .bank_row      (bank_row),
      .rank_cke      (rank_cke),
      .rank_sr       (rank_sr),
      .rank_xpr      (rank_xpr),
      .rank_normal   (rank_normal),
      .rank_mpr      (rank_mpr),
      .rank_wlev     (rank_wlev),
      .rank_pda      (rank_pda),
      .rank_gear_wait(rank_gear_wait),
      .rank_owner    (rank_owner),
      .rank_act_hold (rank_act_hold)
  );

  // ==========================================================================
  // Timers
  // ==========================================================================
  scd_bank_timing #(
      .RANKS          (RANKS),
      .BANKS_PER_GROUP(BANKS_PER_GROUP),
      .RD_RUN         (RD_RUN)
  ) u_timing (
      .clk         (clk),
      .rst_n       (rst_n),
      .allowed     (allowed),
      .d_rcd       (d_rcd),
      .d_ras       (d_ras),
      .d_rc        (d_rc),
      .d_rtp       (d_rtp),
      .d_rp        (d_rp),
      .d_rrd_l     (d_rrd_l),
      .d_rrd_s     (d_rrd_s),
      .d_faw       (d_faw),
      .d_ccd_s     (d_ccd_s),
      .d_ccd_l     (d_ccd_l),
      .d_rr        (d_rr),
      .d_ww        (d_ww),
      .d_rtw       (d_rtw),
      .d_mod       (d_mod),
      .d_mod_pda   (d_mod_pda),
      .d_mod_gear  (d_mod_gear),
      .d_mrd_pda   (d_mrd_pda),
      .d_mrd       (d_mrd),
      .d_cke       (d_cke),
      .d_ckesr     (d_ckesr),
      .d_wr        (d_wr),
      .d_apr       (d_apr),
      .d_apw       (d_apw),
      .d_wtr_l     (d_wtr_l),
      .d_wtr_s     (d_wtr_s),
      .d_r2r       (d_r2r),
      .d_w2w       (d_w2w),
      .d_w2r       (d_w2r),
      .d_rdpd      (d_rdpd),
      .d_busy_rd   (d_busy_rd),
      .d_busy_wr   (d_busy_wr),
      .d_rfc       (d_rfc),
      .d_xs        (d_xs),
      .d_xsdll     (d_xsdll),
      .d_xp        (d_xp),
      .d_xpr       (d_xpr),
      .d_zqinit    (d_zqinit),
      .d_zqcs      (d_zqcs),
      .d_rdlat0    (d_rdlat0),
      .d_rdlat1    (d_rdlat1),
      .d_run_01    (d_run_01),
      .d_run_10    (d_run_10),
      .restart     (restart),
      .r_ap        (r_ap),
      .r_ww        (r_ww),
      .r_mod       (r_mod),
      .r_mrd       (r_mrd),
      .r_cke       (r_cke),
      .r_any       (r_any),
      .m_phase     (m_phase),
      .m_cmd       (m_cmd),
      .m_rank      (m_rank),
      .m_bank      (m_bank),
      .m_pda       (m_pda),
      .m_xpr       (m_xpr),
      .c_phase     (c_phase),
      .c_rank      (s_cas_rank),
      .c_bank      (c_bank),
      .c_write     (s_cas_write),
      .c_ap        (s_cas_ap),
      .p_phase     (p_phase),
      .p_bank      (p_bank),
      .a_phase     (a_phase),
      .a_rank      (s_act_rank),
      .a_bank      (a_bank),
      .rd_tag_full (rd_tag_full),
      .rd_tag_one  (rd_tag_one),
      .act_mask    (act_mask),
      .rd_mask     (rd_mask),
      .wr_mask     (wr_mask),
      .pre_mask    (pre_mask),
      .prea_mask   (prea_mask),
      .ref_mask    (ref_mask),
      .sre_mask    (sre_mask),
      .mrs_mask    (mrs_mask),
      .pde_mask    (pde_mask),
      .cke_mask    (cke_mask),
      .bus_wr_mask (bus_wr_mask),
      .hint_act    (act_ok_timed),
      .hint_rd     (bank_rd_ok),
      .hint_wr     (bank_wr_ok),
      .hint_pre    (bank_pre_ok),
      .rank_rd_none(rank_rd_none),
      .bus_idle    (bus_idle)
  );

  genvar r;
  generate
    for (r = 0; r < RANKS; r = r + 1) begin : g_act_ok
      assign bank_act_ok[r*RANK_BANKS+:RANK_BANKS] = act_ok_timed[r*RANK_BANKS+:RANK_BANKS] &
          {RANK_BANKS{~rank_act_hold[r]}};
    end
  endgenerate

  // No timer restricts any command of the clock before. A register apply
  // waits for it, so that no minimum started under the old timings is still
  // running when the new ones load.
  reg timers_idle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      timers_idle_reg <= 1'b0;
    end else begin
      timers_idle_reg <= &{act_mask, rd_mask, wr_mask, pre_mask, prea_mask, ref_mask, sre_mask,
                           mrs_mask, pde_mask, cke_mask, bus_wr_mask};
    end
  end

  assign timers_idle = timers_idle_reg;

  // ==========================================================================
  // Placement
  // ==========================================================================
  scd_bank_place #(
      .RANKS          (RANKS),
      .BANKS_PER_GROUP(BANKS_PER_GROUP)
  ) u_place (
      .allowed       (place_allowed),
      .sync_allowed  (sync_allowed),
      .dfi_hold      (dfi_hold),
      .s_cas_valid   (s_cas_valid),
      .s_cas_write   (s_cas_write),
      .s_cas_rank    (s_cas_rank),
      .s_cas_bg      (s_cas_bg),
      .s_cas_ba      (s_cas_ba),
      .s_act_valid   (s_act_valid),
      .s_act_rank    (s_act_rank),
      .s_act_bg      (s_act_bg),
      .s_act_ba      (s_act_ba),
      .s_pre_valid   (s_pre_valid),
      .s_pre_rank    (s_pre_rank),
      .s_pre_bg      (s_pre_bg),
      .s_pre_ba      (s_pre_ba),
      .cas_accept    (cas_accept),
      .act_accept    (act_accept),
      .pre_accept    (pre_accept),
      .mnt_valid     (mnt_valid),
      .mnt_cmd       (mnt_cmd),
      .mnt_rank      (mnt_rank),
      .mnt_bg        (mnt_bg),
      .mnt_ba        (mnt_ba),
      .mnt_addr      (mnt_addr),
      .mnt_tag       (mnt_tag),
      .mnt_ref_urgent(mnt_ref_urgent),
      .mnt_ready     (mnt_ready),
      .bank_open     (bank_open),
      .rank_cke      (rank_cke),
      .rank_sr       (rank_sr),
      .rank_normal   (rank_normal),
      .rank_mpr      (rank_mpr),
      .rank_owner    (rank_owner),
      .rank_act_hold (rank_act_hold),
      .act_mask      (act_mask),
      .rd_mask       (rd_mask),
      .wr_mask       (wr_mask),
      .pre_mask      (pre_mask),
      .prea_mask     (prea_mask),
      .ref_mask      (ref_mask),
      .sre_mask      (sre_mask),
      .mrs_mask      (mrs_mask),
      .pde_mask      (pde_mask),
      .cke_mask      (cke_mask),
      .bus_wr_mask   (bus_wr_mask),
      .m_phase       (m_phase),
      .m_cmd         (m_cmd),
      .m_rank        (m_rank),
      .m_bank        (m_bank),
      .m_bg          (m_bg),
      .m_ba          (m_ba),
      .m_addr        (m_addr),
      .m_tag         (m_tag),
      .m_source      (m_source),
      .m_pda         (m_pda),
      .c_phase       (c_phase),
      .c_bank        (c_bank),
      .p_phase       (p_phase),
      .p_bank        (p_bank),
      .a_phase       (a_phase),
      .a_bank        (a_bank)
  );

  // ==========================================================================
  // Slot bus
  // ==========================================================================
  scd_bank_slot #(
      .RANKS(RANKS)
  ) u_slot (
      .clk           (clk),
      .rst_n         (rst_n),
      .dram_reset_n  (dram_reset_n),
      .rank_cke      (rank_cke),
      .m_phase       (m_phase),
      .m_cmd         (m_cmd),
      .m_rank        (m_rank),
      .m_bg          (m_bg),
      .m_ba          (m_ba),
      .m_addr        (m_addr),
      .m_tag         (m_tag),
      .m_source      (m_source),
      .c_phase       (c_phase),
      .c_write       (s_cas_write),
      .c_ap          (s_cas_ap),
      .c_rank        (s_cas_rank),
      .c_bg          (s_cas_bg),
      .c_ba          (s_cas_ba),
      .c_col         (s_cas_col),
      .c_tag         (s_cas_tag),
      .p_phase       (p_phase),
      .p_rank        (s_pre_rank),
      .p_bg          (s_pre_bg),
      .p_ba          (s_pre_ba),
      .a_phase       (a_phase),
      .a_rank        (s_act_rank),
      .a_bg          (s_act_bg),
      .a_ba          (s_act_ba),
      .a_row         (s_act_row),
      .m_slot_valid  (m_slot_valid),
      .m_slot_cmd    (m_slot_cmd),
      .m_slot_rank   (m_slot_rank),
      .m_slot_bg     (m_slot_bg),
      .m_slot_ba     (m_slot_ba),
      .m_slot_addr   (m_slot_addr),
      .m_slot_src    (m_slot_src),
      .m_slot_tag    (m_slot_tag),
      .m_slot_cke    (m_slot_cke),
      .m_slot_reset_n(m_slot_reset_n)
  );

endmodule
