// ============================================================================
// scd_bank_rules.sv : DDR4 command timing rules on the slot bus
// ============================================================================
`include "scd_defs.vh"

module scd_bank_rules #(
    parameter RANKS           = 2,
    parameter BANKS_PER_GROUP = 4,
    parameter WCRC_EN         = 1,
    parameter AGE_W           = 16,
    parameter TIME_W          = 20,
    parameter TRACK_ONE       = 0,
    parameter RD_RUN          = `SCD_RD_RUN
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic [                                `SCD_CFG_TIM_W-1:0] cfg_tim,
    input  logic [                                   `SCD_FEAT_W-1:0] cfg_feat,
    input  logic [                                               7:0] cfg_rdlat_r0,
    input  logic [                                               7:0] cfg_rdlat_r1,
    input  logic [                                   `SCD_PHASES-1:0] slot_valid,
    input  logic [                        `SCD_PHASES*`SCD_CMD_W-1:0] slot_cmd,
    input  logic [                                   `SCD_PHASES-1:0] slot_rank,
    input  logic [                         `SCD_PHASES*`SCD_BG_W-1:0] slot_bg,
    input  logic [                         `SCD_PHASES*`SCD_BA_W-1:0] slot_ba,
    input  logic [                  `SCD_PHASES*`SCD_DRAM_ADDR_W-1:0] slot_addr,
    input  logic                                                      slot_reset_n,
    input  logic [$clog2(RANKS*`SCD_BANK_GROUPS*BANKS_PER_GROUP)-1:0] watch,
    output logic [                                   `SCD_PHASES-1:0] viol,
    output logic [                                         RANKS-1:0] rank_cke,
    output logic [                                         RANKS-1:0] rank_sr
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

  // TIME_W holds the widest field and every sum below. A proof with narrow
  // fields sets it small, so that the sums stay narrow.
  typedef logic [TIME_W-1:0] time_t;

  time_t t_rcd, t_rp, t_ras, t_rc, t_rtp, t_wr, t_ccd_s, t_ccd_l, t_rrd_s, t_rrd_l;
  time_t t_wtr_s, t_wtr_l, t_faw, t_rl, t_wl, t_rfc, t_xp, t_cke, t_ckesr, t_mod;
  time_t t_xs, t_xsdll, t_zqinit, t_zqcs, t_xpr, t_mrd, t_rtw, t_r2r, t_w2w, t_w2r, t_bl;

  always_comb begin
    t_rcd   = cfg_tim[`SCD_TIM_RCD];
    t_rp    = cfg_tim[`SCD_TIM_RP];
    t_ras   = cfg_tim[`SCD_TIM_RAS];
    t_rc    = cfg_tim[`SCD_TIM_RC];
    t_rtp   = cfg_tim[`SCD_TIM_RTP];
    t_wr    = crc_dm ? cfg_tim[`SCD_TIM_WR_CRC_DM] : cfg_tim[`SCD_TIM_WR];
    t_ccd_s = cfg_tim[`SCD_TIM_CCD_S];
    t_ccd_l = cfg_tim[`SCD_TIM_CCD_L];
    t_rrd_s = cfg_tim[`SCD_TIM_RRD_S];
    t_rrd_l = cfg_tim[`SCD_TIM_RRD_L];
    t_wtr_s = crc_dm ? cfg_tim[`SCD_TIM_WTR_S_CRC_DM] : cfg_tim[`SCD_TIM_WTR_S];
    t_wtr_l = crc_dm ? cfg_tim[`SCD_TIM_WTR_L_CRC_DM] : cfg_tim[`SCD_TIM_WTR_L];
    t_faw   = cfg_tim[`SCD_TIM_FAW];
    t_rl    = cfg_tim[`SCD_TIM_RL];
    t_wl    = cfg_tim[`SCD_TIM_WL];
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
  localparam CW = (AW > TIME_W ? AW : TIME_W) + 1;

  function automatic logic met(input logic [AW-1:0] age, input time_t d);
    met = (age == OLD) || (CW'(age) >= CW'(d));
  endfunction

  // the same, for a gap of `d` CK less `less` CK
  function automatic logic met_less(input logic [AW-1:0] age, input time_t d, input time_t less);
    met_less = (age == OLD) || (CW'(age) + CW'(less) >= CW'(d));
  endfunction

  // JESD79-4, READ and WRITE with auto-precharge: the internal precharge
  // starts at the later of tRTP after an RDA (WL + BL + tWR after a WRA) and
  // tRAS after the ACT, and the next ACT waits tRP after it. Both bounds are
  // checked as ages, the ACT being older than the column command.
  function automatic logic auto_pre_met(input logic [AW-1:0] act, input logic [AW-1:0] rda,
                                        input logic [AW-1:0] wra);
    auto_pre_met = met(rda, t_rtp + t_rp) && met(wra, t_wl + t_bl + t_wr + t_rp)
        && (((rda == OLD) && (wra == OLD)) || met(act, t_ras + t_rp));
  endfunction

  function automatic logic [AW-1:0] older(input logic [AW-1:0] age);
    older = (age == OLD) ? OLD : age + 1'b1;
  endfunction

  // nominal burst start of a read, in CK after its command
  localparam RUN_W = $clog2(RD_RUN + 2);

  function automatic time_t read_lat(input logic r);
    read_lat = r ? cfg_rdlat_r1 : cfg_rdlat_r0;
  endfunction

  // ==========================================================================
  // State: the age in CK of the last command of each kind
  // ==========================================================================
  typedef struct packed {
    logic [NBT-1:0]                open;
    logic [NBT-1:0][AW-1:0]        b_act;
    logic [NBT-1:0][AW-1:0]        b_pre;
    logic [NBT-1:0][AW-1:0]        b_rd;
    logic [NBT-1:0][AW-1:0]        b_wr;
    logic [NBT-1:0][AW-1:0]        b_rda;
    logic [NBT-1:0][AW-1:0]        b_wra;
    logic [NGT-1:0][AW-1:0]        g_act;
    logic [NGT-1:0][AW-1:0]        g_cas;
    logic [NGT-1:0][AW-1:0]        g_wr;
    logic [RANKS-1:0][3:0][AW-1:0] r_act;
    logic [RANKS-1:0][AW-1:0]      r_rd;
    logic [RANKS-1:0][AW-1:0]      r_wr;
    logic [RANKS-1:0][AW-1:0]      r_ref;
    logic [RANKS-1:0][AW-1:0]      r_srx;
    logic [RANKS-1:0][AW-1:0]      r_pdx;
    logic [RANKS-1:0][AW-1:0]      r_pde;
    logic [RANKS-1:0][AW-1:0]      r_sre;
    logic [RANKS-1:0][AW-1:0]      r_mrs;
    logic [RANKS-1:0][AW-1:0]      r_sync;
    logic [RANKS-1:0][AW-1:0]      r_zql;
    logic [RANKS-1:0][AW-1:0]      r_zqs;
    logic [RANKS-1:0]              cke;
    logic [RANKS-1:0]              sr;
    logic [RANKS-1:0]              xpr;
    logic [RANKS-1:0]              first;
    logic [RANKS-1:0]              mpr;
    logic [AW-1:0]                 any_cmd;
    logic [AW-1:0]                 any_sync;
    logic                          run_on;
    logic [TIME_W-1:0]             run_end;
    logic [RUN_W-1:0]              run_reads;
  } state_t;

  // power-up: every bank closed, CKE low, every event long past
  function automatic state_t power_up();
    state_t value;
    value           = '1;
    value.open      = '0;
    value.cke       = '0;
    value.sr        = '0;
    value.first     = '0;
    value.mpr       = '0;
    value.run_on    = 1'b0;
    value.run_reads = '0;
    power_up        = value;
  endfunction

  state_t                  state_reg;
  state_t                  state_next;

  // ==========================================================================
  // Rules, phase by phase
  // ==========================================================================
  logic   [`SCD_CMD_W-1:0] cmd;
  logic                    rank;
  integer                  grp;
  integer                  bank;
  logic                    ok;
  logic                    is_rd;
  logic                    is_wr;
  logic                    is_close;

  always_comb begin
    state_next = state_reg;
    viol = '0;

    for (int p = 0; p < NP; p++) begin
      cmd = slot_cmd[p*`SCD_CMD_W+:`SCD_CMD_W];
      rank = (RANKS > 1) ? slot_rank[p] : 1'b0;
      grp = {rank, slot_bg[p*`SCD_BG_W+:`SCD_BG_W]};
      bank = grp * BANKS_PER_GROUP + slot_ba[p*`SCD_BA_W+:`SCD_BA_W];
      is_rd = (cmd == `SCD_CMD_RD) || (cmd == `SCD_CMD_RDA);
      is_wr = (cmd == `SCD_CMD_WR) || (cmd == `SCD_CMD_WRA);
      is_close = (cmd == `SCD_CMD_REF) || (cmd == `SCD_CMD_ZQCL) || (cmd == `SCD_CMD_ZQCS)
          || (cmd == `SCD_CMD_MRS) || (cmd == `SCD_CMD_SRE);
      ok = 1'b1;

      if (slot_valid[p]) begin
        // gear-down, and the NOP on the command bus for tGEAR_setup and
        // tGEAR_hold around a sync pulse
        if (gear && p[0]) ok = 1'b0;
        ok &= met(state_next.any_sync, 4);
        if (cmd == `SCD_CMD_NOP) ok &= met(state_next.any_cmd, 3);

        for (int r = 0; r < RANKS; r++) begin
          if (r == rank) begin
            // power exits
            if (cmd == `SCD_CMD_PDX) begin
              ok &= !state_next.cke[r] && !state_next.sr[r];
              ok &= met(state_next.r_pde[r], t_cke);
            end else if (cmd == `SCD_CMD_SRX) begin
              ok &= !state_next.cke[r] && state_next.sr[r];
              ok &= met(state_next.r_sre[r], t_ckesr);
            end else begin
              // every other command
              ok &= state_next.cke[r];
              ok &= met(state_next.r_ref[r], t_rfc);
              ok &= met(state_next.r_srx[r], t_xs);
              ok &= met(state_next.r_pdx[r], state_next.first[r] ? t_xpr : t_xp);
              ok &= met(state_next.r_zql[r], t_zqinit);
              ok &= met(state_next.r_zqs[r], t_zqcs);
              ok &= met(state_next.r_mrs[r], (cmd == `SCD_CMD_MRS) ? t_mrd : t_mod);
              ok &= met(state_next.r_sync[r], t_mod + 4);
            end

            // Gear-down sync pulse, a NOP: tSYNC_GEAR after the MRS, and
            // tCMD_GEAR (tMOD + 4 CK) before every later command (JESD79-4,
            // Gear-down Mode)
            if (cmd == `SCD_CMD_NOP) ok &= met(state_next.r_mrs[r], t_mod + 4);

            // rank closed
            if (is_close) begin
              for (int i = 0; i < NBT; i++) begin
                if ((bank_at(i) / BPR) == r) begin
                  ok &= !state_next.open[i];
                  ok &= met(state_next.b_pre[i], t_rp);
                  ok &= met(state_next.b_act[i], t_rc);
                  ok &= auto_pre_met(state_next.b_act[i], state_next.b_rda[i], state_next.b_wra[i]);
                end
              end
            end

            // bursts done before CKE low
            if ((cmd == `SCD_CMD_SRE) || (cmd == `SCD_CMD_PDE)) begin
              ok &= met(state_next.r_rd[r], t_rl + 5);
              ok &= met(state_next.r_wr[r], t_wl + t_bl + t_wr);
              ok &= met(state_next.r_pdx[r], t_cke);
              ok &= met(state_next.r_srx[r], t_cke);
            end

            // activate
            if (cmd == `SCD_CMD_ACT) begin
              ok &= met(state_next.r_act[r][0], t_rrd_s);
              ok &= met(state_next.r_act[r][3], t_faw);
            end

            // column commands of this rank, tCCD_S in either direction
            if (is_rd) begin
              ok &= met(state_next.r_rd[r], t_ccd_s);
              ok &= met(state_next.r_wr[r], t_ccd_s);
              ok &= met(state_next.r_rd[r], 4);
              ok &= met(state_next.r_wr[r], t_wl + t_bl + t_wtr_s);
              ok &= met(state_next.r_srx[r], t_xsdll);
              ok &= met(state_next.r_sync[r], t_xsdll);
            end
            if (is_wr) begin
              ok &= met(state_next.r_wr[r], t_ccd_s);
              ok &= met(state_next.r_rd[r], t_ccd_s);
              ok &= met(state_next.r_wr[r], t_bl);
            end

            // all banks for PREA
            if (cmd == `SCD_CMD_PREA) begin
              for (int i = 0; i < NBT; i++) begin
                if ((bank_at(i) / BPR) == r) begin
                  ok &= met(state_next.b_act[i], t_ras);
                  ok &= met(state_next.b_rd[i], t_rtp);
                  ok &= met(state_next.b_wr[i], t_wl + t_bl + t_wr);
                end
              end
            end
          end else begin
            // rank switches
            if (is_rd) begin
              ok &= met(state_next.r_rd[r], 4 + t_r2r);
              ok &= met_less(state_next.r_wr[r], t_wl + t_bl + t_w2r, t_rl);
            end
            if (is_wr) ok &= met(state_next.r_wr[r], t_bl + t_w2w);
          end
          if (is_wr) ok &= met(state_next.r_rd[r], t_rtw);
        end

        // Read runs: a read whose burst would start at or before the end of
        // a full run breaks the rule.
        if (is_rd && state_next.run_on && (state_next.run_reads >= RD_RUN))
          ok &= CW'(read_lat(rank)) > CW'(state_next.run_end);

        // bank group
        for (int i = 0; i < NGT; i++) begin
          if (group_at(i) == grp) begin
            if (cmd == `SCD_CMD_ACT) ok &= met(state_next.g_act[i], t_rrd_l);
            if (is_rd || is_wr) ok &= met(state_next.g_cas[i], t_ccd_l);
            if (is_rd) ok &= met(state_next.g_wr[i], t_wl + t_bl + t_wtr_l);
          end
        end

        // bank
        for (int i = 0; i < NBT; i++) begin
          if (bank_at(i) == bank) begin
            if (cmd == `SCD_CMD_ACT) begin
              ok &= !state_next.open[i];
              ok &= met(state_next.b_act[i], t_rc);
              ok &= met(state_next.b_pre[i], t_rp);
              ok &= auto_pre_met(state_next.b_act[i], state_next.b_rda[i], state_next.b_wra[i]);
            end
            if (is_rd) begin
              ok &= state_next.open[i] || state_next.mpr[rank];
              if (!state_next.mpr[rank]) ok &= met(state_next.b_act[i], t_rcd);
            end
            if (is_wr) begin
              ok &= state_next.open[i];
              ok &= met(state_next.b_act[i], t_rcd);
            end
            if (cmd == `SCD_CMD_PRE) begin
              ok &= met(state_next.b_act[i], t_ras);
              ok &= met(state_next.b_rd[i], t_rtp);
              ok &= met(state_next.b_wr[i], t_wl + t_bl + t_wr);
            end
          end
        end
        viol[p] = !ok;
        state_next.any_cmd = '0;
        if (cmd == `SCD_CMD_NOP) state_next.any_sync = '0;

        // ====================================================================
        // Record the command
        // ====================================================================
        for (int i = 0; i < NBT; i++) begin
          if (bank_at(i) == bank) begin
            if (cmd == `SCD_CMD_ACT) begin
              state_next.open[i]  = 1'b1;
              state_next.b_act[i] = '0;
              state_next.b_rda[i] = OLD;
              state_next.b_wra[i] = OLD;
            end
            if (is_rd) state_next.b_rd[i] = '0;
            if (is_wr) state_next.b_wr[i] = '0;
            if (cmd == `SCD_CMD_RDA) begin
              state_next.open[i]  = 1'b0;
              state_next.b_rda[i] = '0;
            end
            if (cmd == `SCD_CMD_WRA) begin
              state_next.open[i]  = 1'b0;
              state_next.b_wra[i] = '0;
            end
            if (cmd == `SCD_CMD_PRE) begin
              state_next.open[i]  = 1'b0;
              state_next.b_pre[i] = '0;
            end
          end
          if ((cmd == `SCD_CMD_PREA) && ((bank_at(i) / BPR) == rank)) begin
            state_next.open[i]  = 1'b0;
            state_next.b_pre[i] = '0;
          end
        end
        for (int i = 0; i < NGT; i++) begin
          if (group_at(i) == grp) begin
            if (cmd == `SCD_CMD_ACT) state_next.g_act[i] = '0;
            if (is_rd || is_wr) state_next.g_cas[i] = '0;
            if (is_wr) state_next.g_wr[i] = '0;
          end
        end
        if (is_rd) begin
          if (state_next.run_on && (CW'(read_lat(rank)) == CW'(state_next.run_end))) begin
            if (state_next.run_reads <= RD_RUN) state_next.run_reads = state_next.run_reads + 1'b1;
          end else begin
            state_next.run_reads = 1;
          end
          state_next.run_on  = 1'b1;
          state_next.run_end = read_lat(rank) + 4;
        end
        for (int r = 0; r < RANKS; r++) begin
          if (r == rank) begin
            case (cmd)
              `SCD_CMD_ACT: begin
                state_next.r_act[r][3] = state_next.r_act[r][2];
                state_next.r_act[r][2] = state_next.r_act[r][1];
                state_next.r_act[r][1] = state_next.r_act[r][0];
                state_next.r_act[r][0] = '0;
              end
              `SCD_CMD_RD, `SCD_CMD_RDA: state_next.r_rd[r] = '0;
              `SCD_CMD_WR, `SCD_CMD_WRA: state_next.r_wr[r] = '0;
              `SCD_CMD_REF:  state_next.r_ref[r] = '0;
              `SCD_CMD_ZQCL: state_next.r_zql[r] = '0;
              `SCD_CMD_ZQCS: state_next.r_zqs[r] = '0;
              `SCD_CMD_NOP:  state_next.r_sync[r] = '0;
              `SCD_CMD_MRS: begin
                state_next.r_mrs[r] = '0;
                if ({slot_bg[p*`SCD_BG_W], slot_ba[p*`SCD_BA_W+:`SCD_BA_W]} == 3'd3)
                  state_next.mpr[r] = slot_addr[p*`SCD_DRAM_ADDR_W+2];
              end
              `SCD_CMD_SRE: begin
                state_next.r_sre[r] = '0;
                state_next.cke[r]   = 1'b0;
                state_next.sr[r]    = 1'b1;
              end
              `SCD_CMD_SRX: begin
                state_next.r_srx[r] = '0;
                state_next.cke[r]   = 1'b1;
                state_next.sr[r]    = 1'b0;
              end
              `SCD_CMD_PDE: begin
                state_next.r_pde[r] = '0;
                state_next.cke[r]   = 1'b0;
              end
              `SCD_CMD_PDX: begin
                state_next.r_pdx[r] = '0;
                state_next.first[r] = state_next.xpr[r];
                state_next.xpr[r]   = 1'b0;
                state_next.cke[r]   = 1'b1;
              end
              default: ;
            endcase
          end
        end
      end

      // one CK passes; the run ends when its end goes by without a read
      if (state_next.run_on) begin
        if (state_next.run_end == '0) state_next.run_on = 1'b0;
        else state_next.run_end = state_next.run_end - 1'b1;
      end
      for (int b = 0; b < NBT; b++) begin
        state_next.b_act[b] = older(state_next.b_act[b]);
        state_next.b_pre[b] = older(state_next.b_pre[b]);
        state_next.b_rd[b]  = older(state_next.b_rd[b]);
        state_next.b_wr[b]  = older(state_next.b_wr[b]);
        state_next.b_rda[b] = older(state_next.b_rda[b]);
        state_next.b_wra[b] = older(state_next.b_wra[b]);
      end
      for (int g = 0; g < NGT; g++) begin
        state_next.g_act[g] = older(state_next.g_act[g]);
        state_next.g_cas[g] = older(state_next.g_cas[g]);
        state_next.g_wr[g]  = older(state_next.g_wr[g]);
      end
      state_next.any_cmd  = older(state_next.any_cmd);
      state_next.any_sync = older(state_next.any_sync);
      for (int r = 0; r < RANKS; r++) begin
        for (int i = 0; i < 4; i++) state_next.r_act[r][i] = older(state_next.r_act[r][i]);
        state_next.r_rd[r]  = older(state_next.r_rd[r]);
        state_next.r_wr[r]  = older(state_next.r_wr[r]);
        state_next.r_ref[r] = older(state_next.r_ref[r]);
        state_next.r_srx[r] = older(state_next.r_srx[r]);
        state_next.r_pdx[r] = older(state_next.r_pdx[r]);
        state_next.r_pde[r] = older(state_next.r_pde[r]);
        state_next.r_sre[r] = older(state_next.r_sre[r]);
        state_next.r_mrs[r] = older(state_next.r_mrs[r]);
        state_next.r_sync[r] = older(state_next.r_sync[r]);
        state_next.r_zql[r] = older(state_next.r_zql[r]);
        state_next.r_zqs[r] = older(state_next.r_zqs[r]);
      end
    end
  end

  assign rank_cke = state_next.cke;
  assign rank_sr  = state_next.sr;

  // ==========================================================================
  // Registers; a DRAM reset returns every device to its power-up state
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || !slot_reset_n) state_reg <= power_up();
    else state_reg <= state_next;
  end

endmodule
