// ============================================================================
// scd_bank_formal.sv : bank unit timing proof harness
// ============================================================================
`include "scd_defs.vh"

module scd_bank_formal #(
    parameter RANKS           = 1,
    parameter BANKS_PER_GROUP = 2,
    parameter WCRC_EN         = 1,
    parameter PROFILE         = 0
) (
    input logic                                   clk,
    input logic [                `SCD_FEAT_W-1:0] cfg_feat,
    input logic                                   s_cas_valid,
    input logic                                   s_cas_write,
    input logic                                   s_cas_rank,
    input logic [                  `SCD_BG_W-1:0] s_cas_bg,
    input logic [                  `SCD_BA_W-1:0] s_cas_ba,
    input logic                                   s_cas_ap,
    input logic                                   s_act_valid,
    input logic                                   s_act_rank,
    input logic [                  `SCD_BG_W-1:0] s_act_bg,
    input logic [                  `SCD_BA_W-1:0] s_act_ba,
    input logic                                   s_pre_valid,
    input logic                                   s_pre_rank,
    input logic [                  `SCD_BG_W-1:0] s_pre_bg,
    input logic [                  `SCD_BA_W-1:0] s_pre_ba,
    input logic [              `SCD_MNT_SRCS-1:0] mnt_valid,
    input logic [   `SCD_MNT_SRCS*`SCD_CMD_W-1:0] mnt_cmd,
    input logic [              `SCD_MNT_SRCS-1:0] mnt_rank,
    input logic [    `SCD_MNT_SRCS*`SCD_BG_W-1:0] mnt_bg,
    input logic [    `SCD_MNT_SRCS*`SCD_BA_W-1:0] mnt_ba,
    input logic                                   mnt_ref_urgent,
    input logic                                   dfi_hold,
    input logic [$clog2(RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP)-1:0] watch
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam NP = `SCD_PHASES;
  localparam NS = `SCD_MNT_SRCS;
  localparam NB = RANKS * `SCD_BANK_GROUPS * BANKS_PER_GROUP;
  localparam BW = $clog2(NB);

  // ==========================================================================
  // Reset in the first clock only
  // ==========================================================================
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  // The derived delays load one clock after reset, and every source waits
  // far longer than that before its first command.
  logic [1:0] settle_reg = 2'd0;
  always_ff @(posedge clk) if (settle_reg != 2'd2) settle_reg <= settle_reg + 2'd1;
  wire quiet = settle_reg != 2'd2;

  always_comb begin
    if (quiet) assume (!s_cas_valid && !s_act_valid && !s_pre_valid && (mnt_valid == '0));
  end

  // ==========================================================================
  // Timing profiles: small values, distinct where rules could be confused
  // ==========================================================================
  function automatic logic [`SCD_CFG_TIM_W-1:0] profile(input integer n);
    logic [`SCD_CFG_TIM_W-1:0] t;
    t = '0;
    t[`SCD_TIM_RCD]          = (n == 0) ? 2 : 5;
    t[`SCD_TIM_RP]           = (n == 0) ? 2 : 5;
    t[`SCD_TIM_RAS]          = (n == 0) ? 4 : 9;
    t[`SCD_TIM_RC]           = (n == 0) ? 6 : 14;
    t[`SCD_TIM_RTP]          = (n == 0) ? 2 : 4;
    t[`SCD_TIM_WR]           = (n == 0) ? 3 : 6;
    t[`SCD_TIM_CCD_S]        = 4;
    t[`SCD_TIM_CCD_L]        = (n == 0) ? 5 : 6;
    t[`SCD_TIM_RRD_S]        = (n == 0) ? 2 : 4;
    t[`SCD_TIM_RRD_L]        = (n == 0) ? 3 : 5;
    t[`SCD_TIM_WTR_S]        = (n == 0) ? 2 : 3;
    t[`SCD_TIM_WTR_L]        = (n == 0) ? 3 : 5;
    t[`SCD_TIM_FAW]          = (n == 0) ? 9 : 17;
    t[`SCD_TIM_RL]           = (n == 0) ? 9 : 11;
    t[`SCD_TIM_WL]           = 9;
    t[`SCD_TIM_PL]           = 0;
    t[`SCD_TIM_RFC1]         = (n == 0) ? 5 : 13;
    t[`SCD_TIM_RFC2]         = (n == 0) ? 4 : 10;
    t[`SCD_TIM_RFC4]         = (n == 0) ? 3 : 9;
    t[`SCD_TIM_REFI]         = 256;
    t[`SCD_TIM_XP]           = (n == 0) ? 2 : 5;
    t[`SCD_TIM_CKE]          = (n == 0) ? 2 : 4;
    t[`SCD_TIM_CKESR]        = (n == 0) ? 3 : 5;
    t[`SCD_TIM_MOD]          = (n == 0) ? 3 : 6;
    t[`SCD_TIM_XS]           = (n == 0) ? 6 : 15;
    t[`SCD_TIM_XSDLL]        = (n == 0) ? 8 : 19;
    t[`SCD_TIM_ZQINIT]       = (n == 0) ? 6 : 14;
    t[`SCD_TIM_ZQCS]         = (n == 0) ? 4 : 8;
    t[`SCD_TIM_DLLK]         = 12;
    t[`SCD_TIM_XPR]          = (n == 0) ? 2 : 7;
    t[`SCD_TIM_MRD]          = (n == 0) ? 2 : 3;
    t[`SCD_TIM_RTW]          = (n == 0) ? 7 : 9;
    t[`SCD_TIM_R2R_RANK]     = (n == 0) ? 2 : 1;
    t[`SCD_TIM_W2W_RANK]     = (n == 0) ? 2 : 3;
    t[`SCD_TIM_W2R_RANK]     = (n == 0) ? 2 : 1;
    t[`SCD_TIM_WR_CRC_DM]    = (n == 0) ? 4 : 8;
    t[`SCD_TIM_WTR_S_CRC_DM] = (n == 0) ? 3 : 4;
    t[`SCD_TIM_WTR_L_CRC_DM] = (n == 0) ? 4 : 6;
    profile = t;
  endfunction

  wire [`SCD_CFG_TIM_W-1:0] cfg_tim = profile(PROFILE);

  // features: write CRC, DM and gear-down free and held, one refresh mode
  logic [`SCD_FEAT_W-1:0] cfg_feat_reg;
  always_ff @(posedge clk) cfg_feat_reg <= cfg_feat;

  always_comb begin
    assume (cfg_feat[`SCD_FEAT_FGR] == `SCD_FGR_1X);
    assume (cfg_feat[`SCD_FEAT_TWO_RANKS] == (RANKS > 1));
    if (started) assume (cfg_feat == cfg_feat_reg);
  end

  // ==========================================================================
  // Design under proof
  // ==========================================================================
  logic [NS-1:0] mnt_ready;
  logic cas_accept;
  logic act_accept;
  logic pre_accept;
  logic [NB-1:0] bank_open;
  logic [NB*`SCD_ROW_W-1:0] bank_row;
  logic [NB-1:0] bank_rd_ok;
  logic [NB-1:0] bank_wr_ok;
  logic [NB-1:0] bank_act_ok;
  logic [NB-1:0] bank_pre_ok;
  logic [NP-1:0] slot_valid;
  logic [NP*`SCD_CMD_W-1:0] slot_cmd;
  logic [NP-1:0] slot_rank;
  logic [NP*`SCD_BG_W-1:0] slot_bg;
  logic [NP*`SCD_BA_W-1:0] slot_ba;
  logic [NP*`SCD_DRAM_ADDR_W-1:0] slot_addr;
  logic [NP*`SCD_SRC_W-1:0] slot_src;
  logic [NP*`SCD_TAG_W-1:0] slot_tag;
  logic [NP*RANKS-1:0] slot_cke;
  logic slot_reset_n;
  logic bus_idle;

  scd_bank #(
      .RANKS          (RANKS),
      .BANKS_PER_GROUP(BANKS_PER_GROUP),
      .WCRC_EN        (WCRC_EN)
  ) u_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_tim       (cfg_tim),
      .cfg_feat      (cfg_feat),
      .s_cas_valid   (s_cas_valid),
      .s_cas_write   (s_cas_write),
      .s_cas_tag     ('0),
      .s_cas_rank    (s_cas_rank),
      .s_cas_bg      (s_cas_bg),
      .s_cas_ba      (s_cas_ba),
      .s_cas_col     ('0),
      .s_cas_ap      (s_cas_ap),
      .cas_accept    (cas_accept),
      .s_act_valid   (s_act_valid),
      .s_act_rank    (s_act_rank),
      .s_act_bg      (s_act_bg),
      .s_act_ba      (s_act_ba),
      .s_act_row     ('0),
      .act_accept    (act_accept),
      .s_pre_valid   (s_pre_valid),
      .s_pre_rank    (s_pre_rank),
      .s_pre_bg      (s_pre_bg),
      .s_pre_ba      (s_pre_ba),
      .pre_accept    (pre_accept),
      .mnt_valid     (mnt_valid),
      .mnt_cmd       (mnt_cmd),
      .mnt_rank      (mnt_rank),
      .mnt_bg        (mnt_bg),
      .mnt_ba        (mnt_ba),
      .mnt_addr      ('0),
      .mnt_tag       ('0),
      .mnt_ready     (mnt_ready),
      .mnt_ref_urgent(mnt_ref_urgent),
      .dram_reset_n  (1'b1),
      .dfi_hold      (dfi_hold),
      .bank_open     (bank_open),
      .bank_row      (bank_row),
      .bank_rd_ok    (bank_rd_ok),
      .bank_wr_ok    (bank_wr_ok),
      .bank_act_ok   (bank_act_ok),
      .bank_pre_ok   (bank_pre_ok),
      .m_slot_valid  (slot_valid),
      .m_slot_cmd    (slot_cmd),
      .m_slot_rank   (slot_rank),
      .m_slot_bg     (slot_bg),
      .m_slot_ba     (slot_ba),
      .m_slot_addr   (slot_addr),
      .m_slot_src    (slot_src),
      .m_slot_tag    (slot_tag),
      .m_slot_cke    (slot_cke),
      .m_slot_reset_n(slot_reset_n),
      .bus_idle      (bus_idle)
  );

  // ==========================================================================
  // Independent rules on the slot bus
  // ==========================================================================
  logic [NP-1:0] viol;
  logic [RANKS-1:0] rank_cke;
  logic [RANKS-1:0] rank_sr;
  logic [BW-1:0] watch_reg;
  always_ff @(posedge clk) watch_reg <= watch;
  always_comb if (started) assume (watch == watch_reg);

  scd_bank_rules #(
      .RANKS          (RANKS),
      .BANKS_PER_GROUP(BANKS_PER_GROUP),
      .WCRC_EN        (WCRC_EN),
      .AGE_W          (7),
      .TRACK_ONE      (1)
  ) u_rules (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_tim     (cfg_tim),
      .cfg_feat    (cfg_feat),
      .slot_valid  (slot_valid),
      .slot_cmd    (slot_cmd),
      .slot_rank   (slot_rank),
      .slot_bg     (slot_bg),
      .slot_ba     (slot_ba),
      .slot_addr   (slot_addr),
      .slot_reset_n(slot_reset_n),
      .watch       (watch),
      .viol        (viol),
      .rank_cke    (rank_cke),
      .rank_sr     (rank_sr)
  );

  // ==========================================================================
  // Scheduler candidates: one per bank, column and precharge to open banks,
  // activate to closed banks, as the scheduler offers them
  // ==========================================================================
  function automatic integer bank_of(input logic r, input logic [`SCD_BG_W-1:0] g,
                                     input logic [`SCD_BA_W-1:0] b);
    bank_of = ((RANKS > 1 ? r : 1'b0) * `SCD_BANK_GROUPS + g) * BANKS_PER_GROUP + b;
  endfunction

  wire [BW:0] cas_bank = bank_of(s_cas_rank, s_cas_bg, s_cas_ba);
  wire [BW:0] act_bank = bank_of(s_act_rank, s_act_bg, s_act_ba);
  wire [BW:0] pre_bank = bank_of(s_pre_rank, s_pre_bg, s_pre_ba);

  always_comb begin
    if (s_cas_valid) assume ((s_cas_ba < BANKS_PER_GROUP) && bank_open[cas_bank]);
    if (s_act_valid) assume ((s_act_ba < BANKS_PER_GROUP) && !bank_open[act_bank]);
    if (s_pre_valid) assume ((s_pre_ba < BANKS_PER_GROUP) && bank_open[pre_bank]);
    if (s_cas_valid && s_act_valid) assume (cas_bank != act_bank);
    if (s_cas_valid && s_pre_valid) assume (cas_bank != pre_bank);
    if (s_act_valid && s_pre_valid) assume (act_bank != pre_bank);
    if (RANKS == 1) assume (!s_cas_rank && !s_act_rank && !s_pre_rank);
  end

  // ==========================================================================
  // Maintenance sources: requests held until ready, commands of their owner
  // ==========================================================================
  logic [NS-1:0] held_reg;
  logic [NS*(`SCD_CMD_W+1+`SCD_BG_W+`SCD_BA_W)-1:0] fields_reg;
  localparam FW = `SCD_CMD_W + 1 + `SCD_BG_W + `SCD_BA_W;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NS; s++) begin
      held_reg[s] <= rst_n && mnt_valid[s] && !mnt_ready[s];
      fields_reg[s*FW+:FW] <= {mnt_cmd[s*`SCD_CMD_W+:`SCD_CMD_W], mnt_rank[s],
                               mnt_bg[s*`SCD_BG_W+:`SCD_BG_W], mnt_ba[s*`SCD_BA_W+:`SCD_BA_W]};
    end
  end

  logic [`SCD_CMD_W-1:0] c;
  logic r;
  always_comb begin
    for (int s = 0; s < NS; s++) begin
      c = mnt_cmd[s*`SCD_CMD_W+:`SCD_CMD_W];
      r = (RANKS > 1) ? mnt_rank[s] : 1'b0;
      if (held_reg[s]) begin
        assume (mnt_valid[s]);
        assume (fields_reg[s*FW+:FW] == {c, mnt_rank[s], mnt_bg[s*`SCD_BG_W+:`SCD_BG_W],
                                        mnt_ba[s*`SCD_BA_W+:`SCD_BA_W]});
      end
      if (mnt_valid[s]) begin
        if (RANKS == 1) assume (!mnt_rank[s]);
        // sources: refresh owns power, initialization and recovery use MRS
        case (s)
          `SCD_MNT_REF:
          assume ((c == `SCD_CMD_PREA) || (c == `SCD_CMD_REF) || (c == `SCD_CMD_ZQCS)
                  || (c == `SCD_CMD_PDE) || (c == `SCD_CMD_PDX) || (c == `SCD_CMD_SRE)
                  || (c == `SCD_CMD_SRX));
          `SCD_MNT_INIT:
          assume ((c == `SCD_CMD_MRS) || (c == `SCD_CMD_ZQCL));
          `SCD_MNT_ERR:
          assume ((c == `SCD_CMD_MRS) || (c == `SCD_CMD_PREA));
          default: assume (1'b0);
        endcase
        if (c == `SCD_CMD_MRS) assume (mnt_bg[s*`SCD_BG_W+1] == 1'b0);
        // power commands follow the rank's state
        if (c == `SCD_CMD_PDX) assume (!rank_cke[r] && !rank_sr[r]);
        if (c == `SCD_CMD_SRX) assume (!rank_cke[r] && rank_sr[r]);
        if ((c == `SCD_CMD_PDE) || (c == `SCD_CMD_SRE)) assume (rank_cke[r]);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NP; p++) assert (!viol[p]);
    end
  end

endmodule
