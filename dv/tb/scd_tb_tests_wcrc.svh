// ============================================================================
// scd_tb_tests_wcrc.svh : write recovery with write CRC and DM
// ============================================================================

  localparam int WCRC_DM_TWR    = 40;
  localparam int WCRC_DM_TWTR_S = 14;
  localparam int WCRC_DM_TWTR_L = 22;
  localparam int WCRC_DM_ROWS   = 4;
  localparam int WCRC_DM_CLOCKS = 5000;
  localparam int WCRC_DM_NEAR   = 3;
  localparam int WCRC_DM_CASES  = 8;

  // ==========================================================================
  // Traffic
  // ==========================================================================
  // Single lines of eight banks in four bank groups of rank 0 and four rows,
  // so that a write is soon followed by a read of its group or by a
  // precharge of its bank.
  task automatic wcrc_dm_traffic(input int clocks);
    longint stop;
    stop = env.cycle + clocks;
    while (env.cycle < stop) begin
      for (int p = 0; p < 4; p++)
        if (env.rd_q[p].size() + env.wr_q[p].size() < 4) begin
          scd_tb_txn t;
          bit [39:0] a;
          a = loc_addr(0, env.rnd(0, 3), env.rnd(0, 1), env.rnd(0, WCRC_DM_ROWS - 1), env.rnd(0, 127));
          if (env.coin(50)) t = env.make_read(p, env.rnd(0, 7), a, 1);
          else begin
            t = env.make_write(p, env.rnd(0, 7), a, 1);
            if (!lines_free(t)) continue;
          end
          env.push(t);
        end
      wait_clocks(env.rnd(1, 3));
    end
    drain();
    settle(300);
  endtask

  // ==========================================================================
  // Limits reached
  // ==========================================================================
  // Each RD after a WR of rank 0 and each PRE after a WR to its bank is
  // judged against WL + 5 + tWTR_S, WL + 5 + tWTR_L and WL + 5 + tWR of the
  // given set. A command within WCRC_DM_NEAR CK of the latest of its limits
  // counts for the write rule that set that limit.
  task automatic wcrc_dm_reach(input int twr, input int twtr_s, input int twtr_l, output int near_wr,
                               output int near_wtr_s, output int near_wtr_l);
    longint act[16], rd[16], wr[16], wr_bg[4], wr_rank;
    int     wburst;
    wburst     = env.cfg.wburst_ck();
    near_wr    = 0;
    near_wtr_s = 0;
    near_wtr_l = 0;
    foreach (act[b]) begin
      act[b] = NEVER;
      rd[b]  = NEVER;
      wr[b]  = NEVER;
    end
    foreach (wr_bg[g]) wr_bg[g] = NEVER;
    wr_rank = NEVER;

    foreach (dram.log[i]) begin
      cmd_rec_t c;
      int b;
      longint limit_s, limit_l, limit_pre;
      c = dram.log[i];
      if (c.rank != 0) continue;
      b = c.bg * 4 + c.ba;
      case (c.cmd)
        DEV_ACT: act[b] = c.t;
        DEV_WR: begin
          wr[b]        = c.t;
          wr_bg[c.bg]  = c.t;
          wr_rank      = c.t;
        end
        DEV_RD: begin
          rd[b] = c.t;
          if (wr_rank == NEVER) continue;
          limit_s = wr_rank + env.cfg.wl() + wburst + twtr_s;
          limit_l = wr_bg[c.bg] == NEVER ? NEVER : wr_bg[c.bg] + env.cfg.wl() + wburst + twtr_l;
          if (c.t < limit_s || c.t < limit_l)
            env.error($sformatf("RD at CK %0d to group %0d, %0d CK after the last WR of the rank at CK %0d, before WL + %0d + tWTR (%0d CK, tWTR_S %0d, tWTR_L %0d)",
                                c.t, c.bg, c.t - wr_rank, wr_rank, wburst,
                                (limit_l > limit_s ? limit_l : limit_s) - wr_rank, twtr_s, twtr_l));
          else if (limit_l >= limit_s && c.t - limit_l <= WCRC_DM_NEAR) near_wtr_l++;
          else if (limit_s > limit_l && c.t - limit_s <= WCRC_DM_NEAR) near_wtr_s++;
        end
        DEV_PRE: begin
          if (wr[b] == NEVER || wr[b] < act[b]) continue;
          limit_pre = wr[b] + env.cfg.wl() + wburst + twr;
          if (c.t < limit_pre)
            env.error($sformatf("PRE at CK %0d to bank %0d, %0d CK after its WR at CK %0d, WL + %0d + tWR is %0d CK",
                                c.t, b, c.t - wr[b], wr[b], wburst, limit_pre - wr[b]));
          else if (c.t - limit_pre <= WCRC_DM_NEAR && limit_pre >= act[b] + env.cfg.tras &&
                   (rd[b] < act[b] || limit_pre >= rd[b] + env.cfg.al + env.cfg.trtp))
            near_wr++;
        end
        default: ;
      endcase
    end
  endtask

  // ==========================================================================
  // Test: tWR and tWTR with write CRC and DM
  // ==========================================================================
  // TIM12 is programmed above the plain tWR, tWTR_S and tWTR_L before
  // INIT_START. With write CRC and DM both on, the TIM12 values must hold
  // and be reached. With DM off they do not apply, and the plain values must
  // be reached instead, so TIM12 is shown to be used exactly while both are
  // on. The device model judges every command by the values in force.
  task automatic wcrc_dm_round(input bit dm_on);
    int twr, twtr_s, twtr_l, near_wr, near_wtr_s, near_wtr_l;
    longint wr_before, rd_before;
    string label;
    env.cfg.enable_build_features();
    env.cfg.wcrc    = 1;
    env.cfg.page_to = env.rnd(2, 8);
    env.cfg.wr_hi   = 6;
    env.cfg.wr_lo   = 2;
    if (dm_on) begin
      env.cfg.ecc  = 0;
      env.cfg.dm   = 1;
      env.cfg.wdbi = 0;
    end
    env.cfg.update_derived();
    apply_reset(16);
    fw_program();
    u_apb.write(`SCD_REG_TIM12, pack4(WCRC_DM_TWR, WCRC_DM_TWTR_S, WCRC_DM_TWTR_L, 0));
    dram.twr_crc_dm    = WCRC_DM_TWR;
    dram.twtr_s_crc_dm = WCRC_DM_TWTR_S;
    dram.twtr_l_crc_dm = WCRC_DM_TWTR_L;
    fw_init();
    expect_reg(`SCD_REG_TIM12 + ACTIVE_OFFSET, 32'h00FF_FFFF, pack4(WCRC_DM_TWR, WCRC_DM_TWTR_S, WCRC_DM_TWTR_L, 0),
               "TIM12 active copy after INIT_START");
    if (dram.burst_beats() != 10) env.error($sformatf("devices expect BL%0d writes with MR2 A12 set", dram.burst_beats()));
    if (dram.crc_dm() != dm_on)
      env.error($sformatf("device model takes write CRC and DM as %s", dram.crc_dm() ? "both on" : "not both on"));

    twr    = dm_on ? WCRC_DM_TWR : env.cfg.twr;
    twtr_s = dm_on ? WCRC_DM_TWTR_S : env.cfg.twtr_s;
    twtr_l = dm_on ? WCRC_DM_TWTR_L : env.cfg.twtr_l;
    label  = dm_on ? "write CRC and DM" : "write CRC, DM off";

    dram.log.delete();
    dram.log_en = 1;
    wr_before   = dram.n_wr;
    rd_before   = dram.n_rd;
    wcrc_dm_traffic(WCRC_DM_CLOCKS);
    dram.log_en = 0;
    wcrc_dm_reach(twr, twtr_s, twtr_l, near_wr, near_wtr_s, near_wtr_l);
    env.note($sformatf("%s, PAGE_TO %0d: %0d WR, %0d RD; within %0d CK of the limit: %0d PRE by tWR %0d, %0d RD by tWTR_S %0d, %0d RD by tWTR_L %0d",
                       label, env.cfg.page_to, dram.n_wr - wr_before, dram.n_rd - rd_before, WCRC_DM_NEAR,
                       near_wr, twr, near_wtr_s, twtr_s, near_wtr_l, twtr_l));
    if (near_wr < WCRC_DM_CASES || near_wtr_s < WCRC_DM_CASES || near_wtr_l < WCRC_DM_CASES)
      env.error($sformatf("%s: fewer than %0d commands reached tWR %0d, tWTR_S %0d or tWTR_L %0d (%0d, %0d, %0d)",
                          label, WCRC_DM_CASES, twr, twtr_s, twtr_l, near_wr, near_wtr_s, near_wtr_l));
  endtask

  task automatic test_wcrc_dm_timing();
    require_build(env.cfg.build_wcrc, "WCRC_EN=1");
    env.watchdog = 200000;
    wcrc_dm_round(1);
    wcrc_dm_round(0);
  endtask

  // ==========================================================================
  // Registration
  // ==========================================================================
  `SCD_TB_TEST(wcrc_dm_timing, test_wcrc_dm_timing())
