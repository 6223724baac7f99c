// ============================================================================
// scd_bank_rules.sv : DDR4 command timing rules on the slot bus
// ============================================================================
`include "scd_defs.vh"

module scd_bank_rules #(
    parameter RANKS           = 2,
    parameter BANKS_PER_GROUP = 4,
    parameter WCRC_EN         = 1,
    parameter AGE_W           = 16,
    parameter TRACK_ONE       = 0
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [                `SCD_CFG_TIM_W-1:0] cfg_tim,
    input  logic [                   `SCD_FEAT_W-1:0] cfg_feat,
    input  logic [                   `SCD_PHASES-1:0] slot_valid,
    input  logic [        `SCD_PHASES*`SCD_CMD_W-1:0] slot_cmd,
    input  logic [                   `SCD_PHASES-1:0] slot_rank,
    input  logic [         `SCD_PHASES*`SCD_BG_W-1:0] slot_bg,
    input  logic [         `SCD_PHASES*`SCD_BA_W-1:0] slot_ba,
    input  logic [  `SCD_PHASES*`SCD_DRAM_ADDR_W-1:0] slot_addr,
    input  logic                                    slot_reset_n,
    input  logic [$clog2(RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP)-1:0] watch,
    output logic [                   `SCD_PHASES-1:0] viol,
    output logic [                         RANKS-1:0] rank_cke,
    output logic [                         RANKS-1:0] rank_sr
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam NP = `SCD_PHASES;
  localparam NG = RANKS * `SCD_BANK_GROUPS;
  localparam NB = NG * BANKS_PER_GROUP;
  localparam BPR = `SCD_BANK_GROUPS * BANKS_PER_GROUP;
  localparam AW = AGE_W;

  // A proof can follow one bank, named by a free constant, and its group,
  // because a rule broken at any bank is then broken at the watched one.
  localparam NBT = TRACK_ONE ? 1 : NB;
  localparam NGT = TRACK_ONE ? 1 : NG;

  function automatic integer bank_at(input integer i);
    bank_at = TRACK_ONE ? integer'(watch) : i;
  endfunction

  function automatic integer group_at(input integer i);
    group_at = TRACK_ONE ? integer'(watch) / BANKS_PER_GROUP : i;
  endfunction
  localparam [AW-1:0] OLD = {AW{1'b1}};

  // ==========================================================================
  // Timing set in CK
  // ==========================================================================
  wire crc_on = (WCRC_EN != 0) && cfg_feat[`SCD_FEAT_WCRC];
  wire crc_dm = crc_on && cfg_feat[`SCD_FEAT_DM];
  wire gear = cfg_feat[`SCD_FEAT_GEAR_DOWN];

  integer t_rcd, t_rp, t_ras, t_rc, t_rtp, t_wr, t_ccd_s, t_ccd_l, t_rrd_s, t_rrd_l;
  integer t_wtr_s, t_wtr_l, t_faw, t_rl, t_wl, t_rfc, t_xp, t_cke, t_ckesr, t_mod;
  integer t_xs, t_xsdll, t_zqinit, t_zqcs, t_xpr, t_mrd, t_rtw, t_r2r, t_w2w, t_w2r, t_bl;

  always_comb begin
    t_rcd    = cfg_tim[`SCD_TIM_RCD];
    t_rp     = cfg_tim[`SCD_TIM_RP];
    t_ras    = cfg_tim[`SCD_TIM_RAS];
    t_rc     = cfg_tim[`SCD_TIM_RC];
    t_rtp    = cfg_tim[`SCD_TIM_RTP];
    t_wr     = crc_dm ? cfg_tim[`SCD_TIM_WR_CRC_DM] : cfg_tim[`SCD_TIM_WR];
    t_ccd_s  = cfg_tim[`SCD_TIM_CCD_S];
    t_ccd_l  = cfg_tim[`SCD_TIM_CCD_L];
    t_rrd_s  = cfg_tim[`SCD_TIM_RRD_S];
    t_rrd_l  = cfg_tim[`SCD_TIM_RRD_L];
    t_wtr_s  = crc_dm ? cfg_tim[`SCD_TIM_WTR_S_CRC_DM] : cfg_tim[`SCD_TIM_WTR_S];
    t_wtr_l  = crc_dm ? cfg_tim[`SCD_TIM_WTR_L_CRC_DM] : cfg_tim[`SCD_TIM_WTR_L];
    t_faw    = cfg_tim[`SCD_TIM_FAW];
    t_rl     = cfg_tim[`SCD_TIM_RL];
    t_wl     = cfg_tim[`SCD_TIM_WL];
    case (cfg_feat[`SCD_FEAT_FGR])
      `SCD_FGR_2X: t_rfc = cfg_tim[`SCD_TIM_RFC2];
      `SCD_FGR_4X: t_rfc = cfg_tim[`SCD_TIM_RFC4];
      default:     t_rfc = cfg_tim[`SCD_TIM_RFC1];
    endcase
    t_xp     = cfg_tim[`SCD_TIM_XP];
    t_cke    = cfg_tim[`SCD_TIM_CKE];
    t_ckesr  = cfg_tim[`SCD_TIM_CKESR];
    t_mod    = cfg_tim[`SCD_TIM_MOD];
    t_xs     = cfg_tim[`SCD_TIM_XS];
    t_xsdll  = cfg_tim[`SCD_TIM_XSDLL];
    t_zqinit = cfg_tim[`SCD_TIM_ZQINIT];
    t_zqcs   = cfg_tim[`SCD_TIM_ZQCS];
    t_xpr    = cfg_tim[`SCD_TIM_XPR];
    t_mrd    = cfg_tim[`SCD_TIM_MRD];
    t_rtw    = cfg_tim[`SCD_TIM_RTW];
    t_r2r    = cfg_tim[`SCD_TIM_R2R_RANK];
    t_w2w    = cfg_tim[`SCD_TIM_W2W_RANK];
    t_w2r    = cfg_tim[`SCD_TIM_W2R_RANK];
    t_bl     = crc_on ? 5 : 4;
  end

  // a command whose last event of a kind is `age` CK old needs `d` CK
  function automatic logic met(input logic [AW-1:0] age, input integer d);
    met = (d <= 0) || (age == OLD) || (age >= d);
  endfunction

  function automatic logic [AW-1:0] older(input logic [AW-1:0] age);
    older = (age == OLD) ? OLD : age + 1'b1;
  endfunction

  // ==========================================================================
  // State: the age in CK of the last command of each kind
  // ==========================================================================
  logic [NBT-1:0] open_reg;
  logic [AW-1:0] b_act_reg [NBT];
  logic [AW-1:0] b_pre_reg [NBT];
  logic [AW-1:0] b_rd_reg  [NBT];
  logic [AW-1:0] b_wr_reg  [NBT];
  logic [AW-1:0] b_rda_reg [NBT];
  logic [AW-1:0] b_wra_reg [NBT];
  logic [AW-1:0] g_act_reg [NGT];
  logic [AW-1:0] g_cas_reg [NGT];
  logic [AW-1:0] g_wr_reg  [NGT];
  logic [AW-1:0] r_act_reg [RANKS][4];
  logic [AW-1:0] r_rd_reg  [RANKS];
  logic [AW-1:0] r_wr_reg  [RANKS];
  logic [AW-1:0] r_ref_reg [RANKS];
  logic [AW-1:0] r_srx_reg [RANKS];
  logic [AW-1:0] r_pdx_reg [RANKS];
  logic [AW-1:0] r_pde_reg [RANKS];
  logic [AW-1:0] r_sre_reg [RANKS];
  logic [AW-1:0] r_mrs_reg [RANKS];
  logic [AW-1:0] r_zql_reg [RANKS];
  logic [AW-1:0] r_zqs_reg [RANKS];
  logic [RANKS-1:0] cke_reg;
  logic [RANKS-1:0] sr_reg;
  logic [RANKS-1:0] xpr_reg;
  logic [RANKS-1:0] first_reg;
  logic [RANKS-1:0] mpr_reg;

  logic [NBT-1:0] open_next;
  logic [AW-1:0] b_act_next [NBT];
  logic [AW-1:0] b_pre_next [NBT];
  logic [AW-1:0] b_rd_next  [NBT];
  logic [AW-1:0] b_wr_next  [NBT];
  logic [AW-1:0] b_rda_next [NBT];
  logic [AW-1:0] b_wra_next [NBT];
  logic [AW-1:0] g_act_next [NGT];
  logic [AW-1:0] g_cas_next [NGT];
  logic [AW-1:0] g_wr_next  [NGT];
  logic [AW-1:0] r_act_next [RANKS][4];
  logic [AW-1:0] r_rd_next  [RANKS];
  logic [AW-1:0] r_wr_next  [RANKS];
  logic [AW-1:0] r_ref_next [RANKS];
  logic [AW-1:0] r_srx_next [RANKS];
  logic [AW-1:0] r_pdx_next [RANKS];
  logic [AW-1:0] r_pde_next [RANKS];
  logic [AW-1:0] r_sre_next [RANKS];
  logic [AW-1:0] r_mrs_next [RANKS];
  logic [AW-1:0] r_zql_next [RANKS];
  logic [AW-1:0] r_zqs_next [RANKS];
  logic [RANKS-1:0] cke_next;
  logic [RANKS-1:0] sr_next;
  logic [RANKS-1:0] xpr_next;
  logic [RANKS-1:0] first_next;
  logic [RANKS-1:0] mpr_next;

  // ==========================================================================
  // Rules, phase by phase
  // ==========================================================================
  logic [`SCD_CMD_W-1:0] cmd;
  logic                  rank;
  integer                grp;
  integer                bank;
  logic                  ok;
  logic                  is_rd;
  logic                  is_wr;
  logic                  is_close;

  always_comb begin
    open_next  = open_reg;
    b_act_next = b_act_reg;
    b_pre_next = b_pre_reg;
    b_rd_next  = b_rd_reg;
    b_wr_next  = b_wr_reg;
    b_rda_next = b_rda_reg;
    b_wra_next = b_wra_reg;
    g_act_next = g_act_reg;
    g_cas_next = g_cas_reg;
    g_wr_next  = g_wr_reg;
    r_act_next = r_act_reg;
    r_rd_next  = r_rd_reg;
    r_wr_next  = r_wr_reg;
    r_ref_next = r_ref_reg;
    r_srx_next = r_srx_reg;
    r_pdx_next = r_pdx_reg;
    r_pde_next = r_pde_reg;
    r_sre_next = r_sre_reg;
    r_mrs_next = r_mrs_reg;
    r_zql_next = r_zql_reg;
    r_zqs_next = r_zqs_reg;
    cke_next   = cke_reg;
    sr_next    = sr_reg;
    xpr_next   = xpr_reg;
    first_next = first_reg;
    mpr_next   = mpr_reg;
    viol       = '0;

    for (int p = 0; p < NP; p++) begin
      cmd      = slot_cmd[p*`SCD_CMD_W+:`SCD_CMD_W];
      rank     = (RANKS > 1) ? slot_rank[p] : 1'b0;
      grp      = {rank, slot_bg[p*`SCD_BG_W+:`SCD_BG_W]};
      bank     = grp * BANKS_PER_GROUP + slot_ba[p*`SCD_BA_W+:`SCD_BA_W];
      is_rd    = (cmd == `SCD_CMD_RD) || (cmd == `SCD_CMD_RDA);
      is_wr    = (cmd == `SCD_CMD_WR) || (cmd == `SCD_CMD_WRA);
      is_close = (cmd == `SCD_CMD_REF) || (cmd == `SCD_CMD_ZQCL) || (cmd == `SCD_CMD_ZQCS)
          || (cmd == `SCD_CMD_MRS) || (cmd == `SCD_CMD_SRE);
      ok       = 1'b1;

      if (slot_valid[p]) begin
        // gear-down
        if (gear && p[0]) ok = 1'b0;

        for (int r = 0; r < RANKS; r++) begin
          if (r == rank) begin
            // power exits
            if (cmd == `SCD_CMD_PDX) begin
              ok &= !cke_next[r] && !sr_next[r];
              ok &= met(r_pde_next[r], t_cke);
            end else if (cmd == `SCD_CMD_SRX) begin
              ok &= !cke_next[r] && sr_next[r];
              ok &= met(r_sre_next[r], t_ckesr);
            end else begin
              // every other command
              ok &= cke_next[r];
              ok &= met(r_ref_next[r], t_rfc);
              ok &= met(r_srx_next[r], t_xs);
              ok &= met(r_pdx_next[r], first_next[r] ? t_xpr : t_xp);
              ok &= met(r_zql_next[r], t_zqinit);
              ok &= met(r_zqs_next[r], t_zqcs);
              ok &= met(r_mrs_next[r], (cmd == `SCD_CMD_MRS) ? t_mrd : t_mod);
            end

            // rank closed
            if (is_close) begin
              for (int i = 0; i < NBT; i++) begin
                if ((bank_at(i) / BPR) == r) begin
                  ok &= !open_next[i];
                  ok &= met(b_pre_next[i], t_rp);
                  ok &= met(b_act_next[i], t_rc);
                  ok &= met(b_rda_next[i], t_rtp + t_rp);
                  ok &= met(b_wra_next[i], t_wl + t_bl + t_wr + t_rp);
                end
              end
            end

            // bursts done before CKE low
            if ((cmd == `SCD_CMD_SRE) || (cmd == `SCD_CMD_PDE)) begin
              ok &= met(r_rd_next[r], t_rl + 5);
              ok &= met(r_wr_next[r], t_wl + t_bl + t_wr);
              ok &= met(r_pdx_next[r], t_cke);
              ok &= met(r_srx_next[r], t_cke);
            end

            // activate
            if (cmd == `SCD_CMD_ACT) begin
              ok &= met(r_act_next[r][0], t_rrd_s);
              ok &= met(r_act_next[r][3], t_faw);
            end

            // column commands of this rank
            if (is_rd) begin
              ok &= met(r_rd_next[r], t_ccd_s);
              ok &= met(r_rd_next[r], 4);
              ok &= met(r_wr_next[r], t_wl + t_bl + t_wtr_s);
              ok &= met(r_srx_next[r], t_xsdll);
            end
            if (is_wr) begin
              ok &= met(r_wr_next[r], t_ccd_s);
              ok &= met(r_wr_next[r], t_bl);
            end

            // all banks for PREA
            if (cmd == `SCD_CMD_PREA) begin
              for (int i = 0; i < NBT; i++) begin
                if ((bank_at(i) / BPR) == r) begin
                  ok &= met(b_act_next[i], t_ras);
                  ok &= met(b_rd_next[i], t_rtp);
                  ok &= met(b_wr_next[i], t_wl + t_bl + t_wr);
                end
              end
            end
          end else begin
            // rank switches
            if (is_rd) begin
              ok &= met(r_rd_next[r], 4 + t_r2r);
              ok &= met(r_wr_next[r], t_wl + t_bl + t_w2r - t_rl);
              ok &= met(r_wr_next[r], t_wl + t_bl - t_rl);
            end
            if (is_wr) ok &= met(r_wr_next[r], t_bl + t_w2w);
          end
          if (is_wr) ok &= met(r_rd_next[r], t_rtw);
        end

        // bank group
        for (int i = 0; i < NGT; i++) begin
          if (group_at(i) == grp) begin
            if (cmd == `SCD_CMD_ACT) ok &= met(g_act_next[i], t_rrd_l);
            if (is_rd || is_wr) ok &= met(g_cas_next[i], t_ccd_l);
            if (is_rd) ok &= met(g_wr_next[i], t_wl + t_bl + t_wtr_l);
          end
        end

        // bank
        for (int i = 0; i < NBT; i++) begin
          if (bank_at(i) == bank) begin
            if (cmd == `SCD_CMD_ACT) begin
              ok &= !open_next[i];
              ok &= met(b_act_next[i], t_rc);
              ok &= met(b_pre_next[i], t_rp);
              ok &= met(b_rda_next[i], t_rtp + t_rp);
              ok &= met(b_wra_next[i], t_wl + t_bl + t_wr + t_rp);
            end
            if (is_rd) begin
              ok &= open_next[i] || mpr_next[rank];
              if (!mpr_next[rank]) ok &= met(b_act_next[i], t_rcd);
            end
            if (is_wr) begin
              ok &= open_next[i];
              ok &= met(b_act_next[i], t_rcd);
            end
            if (cmd == `SCD_CMD_PRE) begin
              ok &= met(b_act_next[i], t_ras);
              ok &= met(b_rd_next[i], t_rtp);
              ok &= met(b_wr_next[i], t_wl + t_bl + t_wr);
            end
          end
        end
        viol[p] = !ok;

        // ====================================================================
        // Record the command
        // ====================================================================
        for (int i = 0; i < NBT; i++) begin
          if (bank_at(i) == bank) begin
            if (cmd == `SCD_CMD_ACT) begin
              open_next[i]  = 1'b1;
              b_act_next[i] = '0;
              b_rda_next[i] = OLD;
              b_wra_next[i] = OLD;
            end
            if (is_rd) b_rd_next[i] = '0;
            if (is_wr) b_wr_next[i] = '0;
            if (cmd == `SCD_CMD_RDA) begin
              open_next[i]  = 1'b0;
              b_rda_next[i] = '0;
            end
            if (cmd == `SCD_CMD_WRA) begin
              open_next[i]  = 1'b0;
              b_wra_next[i] = '0;
            end
            if (cmd == `SCD_CMD_PRE) begin
              open_next[i]  = 1'b0;
              b_pre_next[i] = '0;
            end
          end
          if ((cmd == `SCD_CMD_PREA) && ((bank_at(i) / BPR) == rank)) begin
            open_next[i]  = 1'b0;
            b_pre_next[i] = '0;
          end
        end
        for (int i = 0; i < NGT; i++) begin
          if (group_at(i) == grp) begin
            if (cmd == `SCD_CMD_ACT) g_act_next[i] = '0;
            if (is_rd || is_wr) g_cas_next[i] = '0;
            if (is_wr) g_wr_next[i] = '0;
          end
        end
        for (int r = 0; r < RANKS; r++) begin
          if (r == rank) begin
            case (cmd)
              `SCD_CMD_ACT: begin
                r_act_next[r][3] = r_act_next[r][2];
                r_act_next[r][2] = r_act_next[r][1];
                r_act_next[r][1] = r_act_next[r][0];
                r_act_next[r][0] = '0;
              end
              `SCD_CMD_RD, `SCD_CMD_RDA: r_rd_next[r] = '0;
              `SCD_CMD_WR, `SCD_CMD_WRA: r_wr_next[r] = '0;
              `SCD_CMD_REF:  r_ref_next[r] = '0;
              `SCD_CMD_ZQCL: r_zql_next[r] = '0;
              `SCD_CMD_ZQCS: r_zqs_next[r] = '0;
              `SCD_CMD_MRS: begin
                r_mrs_next[r] = '0;
                if ({slot_bg[p*`SCD_BG_W], slot_ba[p*`SCD_BA_W+:`SCD_BA_W]} == 3'd3)
                  mpr_next[r] = slot_addr[p*`SCD_DRAM_ADDR_W+2];
              end
              `SCD_CMD_SRE: begin
                r_sre_next[r] = '0;
                cke_next[r]   = 1'b0;
                sr_next[r]    = 1'b1;
              end
              `SCD_CMD_SRX: begin
                r_srx_next[r] = '0;
                cke_next[r]   = 1'b1;
                sr_next[r]    = 1'b0;
              end
              `SCD_CMD_PDE: begin
                r_pde_next[r] = '0;
                cke_next[r]   = 1'b0;
              end
              `SCD_CMD_PDX: begin
                r_pdx_next[r] = '0;
                first_next[r] = xpr_next[r];
                xpr_next[r]   = 1'b0;
                cke_next[r]   = 1'b1;
              end
              default: ;
            endcase
          end
        end
      end

      // one CK passes
      for (int b = 0; b < NBT; b++) begin
        b_act_next[b] = older(b_act_next[b]);
        b_pre_next[b] = older(b_pre_next[b]);
        b_rd_next[b]  = older(b_rd_next[b]);
        b_wr_next[b]  = older(b_wr_next[b]);
        b_rda_next[b] = older(b_rda_next[b]);
        b_wra_next[b] = older(b_wra_next[b]);
      end
      for (int g = 0; g < NGT; g++) begin
        g_act_next[g] = older(g_act_next[g]);
        g_cas_next[g] = older(g_cas_next[g]);
        g_wr_next[g]  = older(g_wr_next[g]);
      end
      for (int r = 0; r < RANKS; r++) begin
        for (int i = 0; i < 4; i++) r_act_next[r][i] = older(r_act_next[r][i]);
        r_rd_next[r]  = older(r_rd_next[r]);
        r_wr_next[r]  = older(r_wr_next[r]);
        r_ref_next[r] = older(r_ref_next[r]);
        r_srx_next[r] = older(r_srx_next[r]);
        r_pdx_next[r] = older(r_pdx_next[r]);
        r_pde_next[r] = older(r_pde_next[r]);
        r_sre_next[r] = older(r_sre_next[r]);
        r_mrs_next[r] = older(r_mrs_next[r]);
        r_zql_next[r] = older(r_zql_next[r]);
        r_zqs_next[r] = older(r_zqs_next[r]);
      end
    end
  end

  assign rank_cke  = cke_next;
  assign rank_sr   = sr_next;

  // ==========================================================================
  // Registers; a DRAM reset returns every device to its power-up state
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || !slot_reset_n) begin
      open_reg  <= '0;
      cke_reg   <= '0;
      sr_reg    <= '0;
      xpr_reg   <= '1;
      first_reg <= '0;
      mpr_reg   <= '0;
      for (int b = 0; b < NBT; b++) begin
        b_act_reg[b] <= OLD;
        b_pre_reg[b] <= OLD;
        b_rd_reg[b]  <= OLD;
        b_wr_reg[b]  <= OLD;
        b_rda_reg[b] <= OLD;
        b_wra_reg[b] <= OLD;
      end
      for (int g = 0; g < NGT; g++) begin
        g_act_reg[g] <= OLD;
        g_cas_reg[g] <= OLD;
        g_wr_reg[g]  <= OLD;
      end
      for (int r = 0; r < RANKS; r++) begin
        for (int i = 0; i < 4; i++) r_act_reg[r][i] <= OLD;
        r_rd_reg[r]  <= OLD;
        r_wr_reg[r]  <= OLD;
        r_ref_reg[r] <= OLD;
        r_srx_reg[r] <= OLD;
        r_pdx_reg[r] <= OLD;
        r_pde_reg[r] <= OLD;
        r_sre_reg[r] <= OLD;
        r_mrs_reg[r] <= OLD;
        r_zql_reg[r] <= OLD;
        r_zqs_reg[r] <= OLD;
      end
    end else begin
      open_reg  <= open_next;
      cke_reg   <= cke_next;
      sr_reg    <= sr_next;
      xpr_reg   <= xpr_next;
      first_reg <= first_next;
      mpr_reg   <= mpr_next;
      b_act_reg <= b_act_next;
      b_pre_reg <= b_pre_next;
      b_rd_reg  <= b_rd_next;
      b_wr_reg  <= b_wr_next;
      b_rda_reg <= b_rda_next;
      b_wra_reg <= b_wra_next;
      g_act_reg <= g_act_next;
      g_cas_reg <= g_cas_next;
      g_wr_reg  <= g_wr_next;
      r_act_reg <= r_act_next;
      r_rd_reg  <= r_rd_next;
      r_wr_reg  <= r_wr_next;
      r_ref_reg <= r_ref_next;
      r_srx_reg <= r_srx_next;
      r_pdx_reg <= r_pdx_next;
      r_pde_reg <= r_pde_next;
      r_sre_reg <= r_sre_next;
      r_mrs_reg <= r_mrs_next;
      r_zql_reg <= r_zql_next;
      r_zqs_reg <= r_zqs_next;
    end
  end

endmodule
