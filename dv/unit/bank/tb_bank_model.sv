// ============================================================================
// tb_bank_model.sv : independent DDR4 command timing model
// ============================================================================
`include "scd_defs.vh"

package tb_bank_pkg;

  // --------------------------------------------------------------------------
  // Timing set in CK, read from the register fields
  // --------------------------------------------------------------------------
  typedef struct {
    int rcd, rp, ras, rc, rtp, wr, ccd_s, ccd_l, rrd_s, rrd_l, wtr_s, wtr_l, faw;
    int rl, wl, pl, rfc, xp, cke, ckesr, mod_t, xs, xsdll, zqinit, zqcs, xpr, mrd;
    int rtw, r2r, w2w, w2r;
    int burst_wr;
    bit gear;
    int rdlat[2];
  } tim_t;

  localparam longint NEVER = -64'sd1000000;

  function automatic tim_t decode_tim(input logic [`SCD_CFG_TIM_W-1:0] t,
                                      input logic [`SCD_FEAT_W-1:0] f, input bit crc_built,
                                      input logic [`SCD_CFG_DFI_W-1:0] d = '0);
    tim_t x;
    x.rcd   = t[`SCD_TIM_RCD];
    x.rp    = t[`SCD_TIM_RP];
    x.ras   = t[`SCD_TIM_RAS];
    x.rc    = t[`SCD_TIM_RC];
    x.rtp   = t[`SCD_TIM_RTP];
    x.wr    = t[`SCD_TIM_WR];
    x.ccd_s = t[`SCD_TIM_CCD_S];
    x.ccd_l = t[`SCD_TIM_CCD_L];
    x.rrd_s = t[`SCD_TIM_RRD_S];
    x.rrd_l = t[`SCD_TIM_RRD_L];
    x.wtr_s = t[`SCD_TIM_WTR_S];
    x.wtr_l = t[`SCD_TIM_WTR_L];
    x.faw   = t[`SCD_TIM_FAW];
    x.rl    = t[`SCD_TIM_RL];
    x.wl    = t[`SCD_TIM_WL];
    x.pl    = t[`SCD_TIM_PL];
    case (f[`SCD_FEAT_FGR])
      `SCD_FGR_2X: x.rfc = t[`SCD_TIM_RFC2];
      `SCD_FGR_4X: x.rfc = t[`SCD_TIM_RFC4];
      default:     x.rfc = t[`SCD_TIM_RFC1];
    endcase
    x.xp       = t[`SCD_TIM_XP];
    x.cke      = t[`SCD_TIM_CKE];
    x.ckesr    = t[`SCD_TIM_CKESR];
    x.mod_t    = t[`SCD_TIM_MOD];
    x.xs       = t[`SCD_TIM_XS];
    x.xsdll    = t[`SCD_TIM_XSDLL];
    x.zqinit   = t[`SCD_TIM_ZQINIT];
    x.zqcs     = t[`SCD_TIM_ZQCS];
    x.xpr      = t[`SCD_TIM_XPR];
    x.mrd      = t[`SCD_TIM_MRD];
    x.rtw      = t[`SCD_TIM_RTW];
    x.r2r      = t[`SCD_TIM_R2R_RANK];
    x.w2w      = t[`SCD_TIM_W2W_RANK];
    x.w2r      = t[`SCD_TIM_W2R_RANK];
    x.burst_wr = (crc_built && f[`SCD_FEAT_WCRC]) ? 5 : 4;
    // DDR4 write recovery and write-to-read with both write CRC and DM on
    if (crc_built && f[`SCD_FEAT_WCRC] && f[`SCD_FEAT_DM]) begin
      x.wr    = t[`SCD_TIM_WR_CRC_DM];
      x.wtr_s = t[`SCD_TIM_WTR_S_CRC_DM];
      x.wtr_l = t[`SCD_TIM_WTR_L_CRC_DM];
    end
    x.gear     = f[`SCD_FEAT_GEAR_DOWN];
    x.rdlat[0] = d[`SCD_DFI_RDLAT_R0];
    x.rdlat[1] = d[`SCD_DFI_RDLAT_R1];
    return x;
  endfunction

  // --------------------------------------------------------------------------
  // Model: the last CK of each command kind per bank, group and rank
  // --------------------------------------------------------------------------
  class bank_model;
    int     ranks;
    int     bpg;
    tim_t   t;

    bit     open       [];
    longint b_act      [];
    longint b_pre      [];
    longint b_rd       [];
    longint b_wr       [];
    longint b_rda      [];
    longint b_wra      [];
    longint g_act      [];
    longint g_cas      [];
    longint g_wr       [];
    longint r_act      [];
    longint r_hist     [] [4];
    longint r_rd       [];
    longint r_wr       [];
    longint r_ref      [];
    longint r_srx      [];
    longint r_pdx      [];
    bit     r_pdx_first[];
    longint r_pde      [];
    longint r_sre      [];
    longint r_mrs      [];
    longint r_sync     [];
    longint any_cmd;
    longint any_sync;
    longint r_pda      [];
    longint r_zqcl     [];
    longint r_zqcs     [];
    bit     r_cke      [];
    bit     r_sr       [];
    bit     r_xpr      [];
    // read runs on the data bus: nominal end of the last burst, reads in its run
    int     rd_run;
    longint run_end;
    int     run_reads;

    function new(int ranks_in, int bpg_in);
      ranks = ranks_in;
      bpg = bpg_in;
      open = new[ranks * 4 * bpg];
      b_act = new[ranks * 4 * bpg];
      b_pre = new[ranks * 4 * bpg];
      b_rd = new[ranks * 4 * bpg];
      b_wr = new[ranks * 4 * bpg];
      b_rda = new[ranks * 4 * bpg];
      b_wra = new[ranks * 4 * bpg];
      g_act = new[ranks * 4];
      g_cas = new[ranks * 4];
      g_wr = new[ranks * 4];
      r_act = new[ranks];
      r_hist = new[ranks];
      r_rd = new[ranks];
      r_wr = new[ranks];
      r_ref = new[ranks];
      r_srx = new[ranks];
      r_pdx = new[ranks];
      r_pdx_first = new[ranks];
      r_pde = new[ranks];
      r_sre = new[ranks];
      r_mrs = new[ranks];
      r_sync = new[ranks];
      r_pda = new[ranks];
      r_zqcl = new[ranks];
      r_zqcs = new[ranks];
      r_cke = new[ranks];
      r_sr = new[ranks];
      r_xpr = new[ranks];
      rd_run = `SCD_RD_RUN;
      reset();
    endfunction

    function void reset();
      run_end   = NEVER;
      run_reads = 0;
      any_cmd   = NEVER;
      any_sync  = NEVER;
      foreach (open[b]) begin
        open[b]  = 0;
        b_act[b] = NEVER;
        b_pre[b] = NEVER;
        b_rd[b]  = NEVER;
        b_wr[b]  = NEVER;
        b_rda[b] = NEVER;
        b_wra[b] = NEVER;
      end
      foreach (g_act[g]) begin
        g_act[g] = NEVER;
        g_cas[g] = NEVER;
        g_wr[g]  = NEVER;
      end
      for (int r = 0; r < ranks; r++) begin
        r_act[r] = NEVER;
        for (int i = 0; i < 4; i++) r_hist[r][i] = NEVER;
        r_rd[r] = NEVER;
        r_wr[r] = NEVER;
        r_ref[r] = NEVER;
        r_srx[r] = NEVER;
        r_pdx[r] = NEVER;
        r_pdx_first[r] = 0;
        r_pde[r] = NEVER;
        r_sre[r] = NEVER;
        r_mrs[r] = NEVER;
        r_sync[r] = NEVER;
        r_pda[r] = NEVER;
        r_zqcl[r] = NEVER;
        r_zqcs[r] = NEVER;
        r_cke[r] = 0;
        r_sr[r] = 0;
        r_xpr[r] = 1;
      end
    endfunction

    function int bank_of(int r, int g, int ba);
      return (r * 4 + g) * bpg + ba;
    endfunction

    // one rule: the command at CK c must come at least d CK after CK last
    static function void need(ref string why, input longint c, input longint last, input longint d,
                              input string name);
      if (last != NEVER && c < last + d && why == "")
        why = $sformatf("%s: CK %0d < %0d + %0d", name, c, last, d);
    endfunction

    function string rank_common(int cmd, int r, longint c);
      string why = "";
      if (!r_cke[r]) why = "command with CKE low";
      need(why, c, r_ref[r], t.rfc, "tRFC");
      need(why, c, r_srx[r], t.xs, "tXS");
      need(why, c, r_pdx[r], r_pdx_first[r] ? t.xpr : t.xp, r_pdx_first[r] ? "tXPR" : "tXP");
      need(why, c, r_zqcl[r], t.zqinit, "tZQinit");
      need(why, c, r_zqcs[r], t.zqcs, "tZQCS");
      if (cmd == `SCD_CMD_MRS) need(why, c, r_mrs[r], t.mrd, "tMRD");
      else need(why, c, r_mrs[r], t.mod_t, "tMOD");
      // JESD79-4, Gear-down Mode: tCMD_GEAR after the sync pulse is tMOD + 4
      need(why, c, r_sync[r], (t.mod_t + 4 > 255) ? 255 : t.mod_t + 4, "tCMD_GEAR");
      // A PDA MRS takes effect at the end of its burst. The wait is capped at
      // 255 CK, which no DDR4 speed bin reaches.
      need(why, c, r_pda[r], (t.wl + t.burst_wr + t.mod_t > 255) ? 255 : t.wl + t.burst_wr + t.mod_t,
           "WL+BL+tMOD after a PDA MRS");
      return why;
    endfunction

    // JESD79-4, READ and WRITE with auto-precharge: the internal precharge
    // starts once tRTP after an RDA (WL + BL + tWR after a WRA) and tRAS
    // after the ACT have both passed. NEVER when the bank was not closed so.
    function longint auto_pre(int b);
      longint start;
      if (b_rda[b] != NEVER) start = b_rda[b] + t.rtp;
      else if (b_wra[b] != NEVER) start = b_wra[b] + t.wl + t.burst_wr + t.wr;
      else return NEVER;
      if (b_act[b] != NEVER && b_act[b] + t.ras > start) start = b_act[b] + t.ras;
      return start;
    endfunction

    function string rank_closed(int r, longint c);
      string why = "";
      for (int k = 0; k < 4 * bpg; k++) begin
        int b = r * 4 * bpg + k;
        if (open[b] && why == "") why = $sformatf("bank %0d open", b);
        need(why, c, b_pre[b], t.rp, "tRP before rank command");
        need(why, c, b_act[b], t.rc, "tRC before rank command");
        need(why, c, auto_pre(b), t.rp, "auto-precharge tRP before rank command");
      end
      return why;
    endfunction

    function string burst_done(int r, longint c);
      string why = "";
      need(why, c, r_rd[r], t.rl + 4 + 1, "read burst before CKE low");
      need(why, c, r_wr[r], t.wl + t.burst_wr + t.wr, "write recovery before CKE low");
      return why;
    endfunction

    // legality of a command at CK c; empty string when legal
    function string check(int cmd, int r, int g, int ba, bit pda, longint c, bit mpr_read);
      string why = "";
      int b = bank_of(r, g, ba);
      int grp = r * 4 + g;
      if (t.gear && (c % 2) != 0) why = "gear-down command on an odd CK";
      // The command bus holds a NOP for 2 CK around a sync pulse, which goes
      // on phase 0 (tGEAR_setup and tGEAR_hold).
      need(why, c, any_sync, 4, "tGEAR_hold");
      if (cmd == `SCD_CMD_NOP) begin
        if (c % 4 != 0 && why == "") why = "sync pulse off phase 0";
        need(why, c, any_cmd, 3, "tGEAR_setup");
      end
      case (cmd)
        `SCD_CMD_ACT: begin
          why = {why, rank_common(cmd, r, c)};
          if (open[b] && why == "") why = "ACT to an open bank";
          need(why, c, b_act[b], t.rc, "tRC");
          need(why, c, b_pre[b], t.rp, "tRP");
          need(why, c, auto_pre(b), t.rp, "tRP after the auto-precharge");
          need(why, c, g_act[grp], t.rrd_l, "tRRD_L");
          need(why, c, r_act[r], t.rrd_s, "tRRD_S");
          need(why, c, r_hist[r][3], t.faw, "tFAW");
        end
        `SCD_CMD_RD, `SCD_CMD_RDA: begin
          why = {why, rank_common(cmd, r, c)};
          if (!open[b] && !mpr_read && why == "") why = "RD to a closed bank";
          if (!mpr_read) need(why, c, b_act[b], t.rcd, "tRCD");
          need(why, c, g_cas[grp], t.ccd_l, "tCCD_L");
          need(why, c, g_wr[grp], t.wl + t.burst_wr + t.wtr_l, "WL+BL+tWTR_L");
          need(why, c, r_rd[r], t.ccd_s, "tCCD_S");
          need(why, c, r_rd[r], 4, "read burst");
          need(why, c, r_wr[r], t.wl + t.burst_wr + t.wtr_s, "WL+BL+tWTR_S");
          need(why, c, r_wr[r], t.ccd_s, "tCCD_S after a write");
          need(why, c, r_srx[r], t.xsdll, "tXSDLL");
          need(why, c, r_sync[r], t.xsdll, "tDLLK after the sync pulse");
          // After a full run the next burst starts at least one CK after its end.
          if (run_reads >= rd_run) need(why, c + t.rdlat[r], run_end, 1, "read run");
          for (int s = 0; s < ranks; s++) begin
            if (s != r) begin
              need(why, c, r_rd[s], 4 + t.r2r, "tR2R_RANK");
              need(why, c, r_wr[s] - t.rl, t.wl + t.burst_wr + t.w2r, "tW2R_RANK");
              need(why, c, r_wr[s] - t.rl, t.wl + t.burst_wr, "data bus overlap");
            end
          end
        end
        `SCD_CMD_WR, `SCD_CMD_WRA: begin
          why = {why, rank_common(cmd, r, c)};
          if (!open[b] && why == "") why = "WR to a closed bank";
          need(why, c, b_act[b], t.rcd, "tRCD");
          need(why, c, g_cas[grp], t.ccd_l, "tCCD_L");
          need(why, c, r_wr[r], t.ccd_s, "tCCD_S");
          need(why, c, r_rd[r], t.ccd_s, "tCCD_S after a read");
          need(why, c, r_wr[r], t.burst_wr, "write burst");
          for (int s = 0; s < ranks; s++) begin
            need(why, c, r_rd[s], t.rtw, "tRTW");
            if (s != r) need(why, c, r_wr[s], t.burst_wr + t.w2w, "tW2W_RANK");
          end
        end
        `SCD_CMD_PRE: begin
          why = {why, rank_common(cmd, r, c)};
          need(why, c, b_act[b], t.ras, "tRAS");
          need(why, c, b_rd[b], t.rtp, "tRTP");
          need(why, c, b_wr[b], t.wl + t.burst_wr + t.wr, "WL+BL+tWR");
        end
        `SCD_CMD_PREA: begin
          why = {why, rank_common(cmd, r, c)};
          for (int k = 0; k < 4 * bpg; k++) begin
            int bb = r * 4 * bpg + k;
            need(why, c, b_act[bb], t.ras, "tRAS (PREA)");
            need(why, c, b_rd[bb], t.rtp, "tRTP (PREA)");
            need(why, c, b_wr[bb], t.wl + t.burst_wr + t.wr, "WL+BL+tWR (PREA)");
          end
        end
        `SCD_CMD_REF, `SCD_CMD_ZQCL, `SCD_CMD_ZQCS, `SCD_CMD_MRS, `SCD_CMD_NOP: begin
          why = {why, rank_common(cmd, r, c), rank_closed(r, c)};
          // A PDA burst counts as a write burst, tCCD_S included.
          if (cmd == `SCD_CMD_MRS && pda) begin
            need(why, c, r_wr[r], t.burst_wr, "PDA burst after write");
            need(why, c, r_wr[r], t.ccd_s, "tCCD_S before PDA burst");
            need(why, c, r_rd[r], t.ccd_s, "tCCD_S after a read before PDA burst");
            for (int s = 0; s < ranks; s++) begin
              need(why, c, r_rd[s], t.rtw, "tRTW before PDA burst");
              if (s != r) need(why, c, r_wr[s], t.burst_wr + t.w2w, "tW2W_RANK before PDA");
            end
          end
        end
        `SCD_CMD_SRE: begin
          why = {why, rank_common(cmd, r, c), rank_closed(r, c), burst_done(r, c)};
          need(why, c, r_pdx[r], t.cke, "tCKE before SRE");
          need(why, c, r_srx[r], t.cke, "tCKE before SRE");
        end
        `SCD_CMD_PDE: begin
          why = {why, rank_common(cmd, r, c), burst_done(r, c)};
          need(why, c, r_pdx[r], t.cke, "tCKE before PDE");
          need(why, c, r_srx[r], t.cke, "tCKE before PDE");
        end
        `SCD_CMD_PDX: begin
          if (r_cke[r] || r_sr[r]) why = {why, "PDX while not in power-down"};
          need(why, c, r_pde[r], t.cke, "tCKE before PDX");
        end
        `SCD_CMD_SRX: begin
          if (r_cke[r] || !r_sr[r]) why = {why, "SRX while not in self-refresh"};
          need(why, c, r_sre[r], t.ckesr, "tCKESR");
        end
        default: why = {why, "unknown command"};
      endcase
      return why;
    endfunction

    // record a placed command
    function void commit(int cmd, int r, int g, int ba, bit pda, longint c);
      int b = bank_of(r, g, ba);
      int grp = r * 4 + g;
      any_cmd = c;
      if (cmd == `SCD_CMD_NOP) any_sync = c;
      case (cmd)
        `SCD_CMD_ACT: begin
          open[b] = 1;
          b_act[b] = c;
          b_rda[b] = NEVER;
          b_wra[b] = NEVER;
          g_act[grp] = c;
          r_act[r] = c;
          r_hist[r][3] = r_hist[r][2];
          r_hist[r][2] = r_hist[r][1];
          r_hist[r][1] = r_hist[r][0];
          r_hist[r][0] = c;
        end
        `SCD_CMD_RD, `SCD_CMD_RDA: begin
          b_rd[b] = c;
          g_cas[grp] = c;
          r_rd[r] = c;
          // a burst that starts where the last one ends continues its run
          if (run_end != NEVER && c + t.rdlat[r] == run_end) run_reads++;
          else run_reads = 1;
          run_end = c + t.rdlat[r] + 4;
          if (cmd == `SCD_CMD_RDA) begin
            open[b]  = 0;
            b_rda[b] = c;
          end
        end
        `SCD_CMD_WR, `SCD_CMD_WRA: begin
          b_wr[b] = c;
          g_cas[grp] = c;
          g_wr[grp] = c;
          r_wr[r] = c;
          if (cmd == `SCD_CMD_WRA) begin
            open[b]  = 0;
            b_wra[b] = c;
          end
        end
        `SCD_CMD_PRE: begin
          open[b]  = 0;
          b_pre[b] = c;
        end
        `SCD_CMD_PREA: begin
          for (int k = 0; k < 4 * bpg; k++) begin
            open[r*4*bpg+k]  = 0;
            b_pre[r*4*bpg+k] = c;
          end
        end
        `SCD_CMD_REF: r_ref[r] = c;
        `SCD_CMD_NOP: r_sync[r] = c;
        `SCD_CMD_ZQCL: r_zqcl[r] = c;
        `SCD_CMD_ZQCS: r_zqcs[r] = c;
        `SCD_CMD_MRS: begin
          r_mrs[r] = c;
          if (pda) r_wr[r] = c;
          if (pda) r_pda[r] = c;
        end
        `SCD_CMD_SRE: begin
          r_sre[r] = c;
          r_cke[r] = 0;
          r_sr[r]  = 1;
        end
        `SCD_CMD_SRX: begin
          r_srx[r] = c;
          r_cke[r] = 1;
          r_sr[r]  = 0;
        end
        `SCD_CMD_PDE: begin
          r_pde[r] = c;
          r_cke[r] = 0;
        end
        `SCD_CMD_PDX: begin
          r_pdx[r] = c;
          r_pdx_first[r] = r_xpr[r];
          r_xpr[r] = 0;
          r_cke[r] = 1;
        end
        default: ;
      endcase
    endfunction
  endclass

endpackage
