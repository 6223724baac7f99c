// ============================================================================
// scd_tb_tests_edge.svh : alert window edges and auto-precharge timing
// ============================================================================

  localparam bit [11:0] EDGE_ERR_WINDOW = 12'h208;
  localparam bit [11:0] EDGE_ERR_STATUS = 12'h214;
  localparam bit [11:0] EDGE_REPLAYS    = 12'h21C;
  localparam bit [11:0] EDGE_HIST_LOG0  = 12'h228;
  localparam bit [11:0] EDGE_DRIFT_CFG1 = 12'h704;

  localparam int EDGE_GLITCH   = 4;
  localparam int EDGE_PAR_WIN  = 11;
  localparam int EDGE_SAMPLES  = 3;
  localparam int EDGE_CRC_PW   = 7;
  localparam int EDGE_HIST_RD  = 2;
  localparam int EDGE_SRC_DRIFT = 5;

  // ==========================================================================
  // DFI monitor
  // ==========================================================================
  // Every command CK, the reads of rank 0 grouped into runs of EDGE_SAMPLES
  // (one PROBE offset of a drift measurement), and the first low alert
  // sample of each pulse, all in DFI CK.
  longint edge_cmd_ck[$];
  longint edge_rd_ck;
  int     edge_rd_run;
  longint edge_group_clock;
  longint edge_group_ck;
  int     edge_groups;
  longint edge_alert_ck;
  int     edge_alerts;
  bit     edge_alert_low;

  always @(posedge clk)
    if (env.dut_reset_seen && rst_n)
      for (int p = 0; p < 4; p++) begin
        longint ck;
        ck = 4 * env.cycle + p;
        if (dfi_cs_n[p*RANKS +: RANKS] != '1) begin
          edge_cmd_ck.push_back(ck);
          if (edge_cmd_ck.size() > 512) void'(edge_cmd_ck.pop_front());
          if (!dfi_cs_n[p*RANKS] && dfi_act_n[p] && dfi_ras_n[p] && !dfi_cas_n[p] && dfi_we_n[p]) begin
            if (edge_rd_run > 0 && ck - edge_rd_ck <= 16) edge_rd_run++;
            else edge_rd_run = 1;
            edge_rd_ck = ck;
            if (edge_rd_run == EDGE_SAMPLES) begin
              edge_group_clock = env.cycle;
              edge_group_ck    = ck;
              edge_groups++;
            end
          end
        end
        if (!dfi_alert_n[p]) begin
          if (!edge_alert_low) begin
            edge_alert_ck = ck;
            edge_alerts++;
          end
          edge_alert_low = 1;
        end else begin
          edge_alert_low = 0;
        end
      end

  // Commands on the DFI from clock first to clock last, both included
  function automatic int edge_cmds_between(longint first, longint last);
    int n;
    n = 0;
    foreach (edge_cmd_ck[i])
      if (edge_cmd_ck[i] >= 4 * first && edge_cmd_ck[i] < 4 * (last + 1)) n++;
    return n;
  endfunction

  // T0 of a pulse whose first low sample is at DFI CK start: the filtered
  // sample completes GLITCH low samples, and the freeze follows the clock
  // holding it by three clocks.
  function automatic longint edge_t0(longint start);
    return (start + EDGE_GLITCH - 1) / 4 + 3;
  endfunction

  task automatic edge_err_window(input int par_win, input int crc_win);
    u_apb.write(EDGE_ERR_WINDOW, {12'h0, 4'd3, 8'(crc_win), 8'(par_win)});
  endtask

  task automatic edge_wait_recovery(input int limit, input string what);
    bit [31:0] v;
    int polls;
    polls = 0;
    do begin
      u_apb.read(EDGE_ERR_STATUS, v);
      polls++;
      if (polls > limit) env.error($sformatf("alert recovery still running (%s), ERR_STATUS 0x%08h", what, v));
    end while (v[0]);
  endtask

  // ==========================================================================
  // Test: a CRC-length pulse with the last drift read at the parity window edge
  // ==========================================================================
  // Commands placed in clock n reach the DFI in clock n + 1, so a drift read
  // seen in DFI clock L was placed in clock L - 1. The pulse is placed from
  // the last read of a PROBE offset so that this clock is T0 - PAR_WIN (in
  // the window) or T0 - PAR_WIN - 1 (just outside it). A trial whose window
  // holds any other command is not counted.
  task automatic edge_window_trial(input bit in_window, output bit counted);
    bit [31:0] count0, count1, status, hist;
    longint read_clock, read_ck, placed, t0, start, deadline;
    int groups, extra;
    string where;
    counted = 0;
    where = in_window ? "at T0 - PAR_WIN, inside the parity window" : "at T0 - PAR_WIN - 1, outside the parity window";

    u_apb.write(`SCD_REG_INT_STATUS, int_bits(`SCD_INT_PAR_REPLAY, `SCD_INT_CRC_REPLAY));
    u_apb.read(EDGE_REPLAYS, count0);

    // last read of a PROBE offset
    groups   = edge_groups + env.rnd(2, 12);
    deadline = env.cycle + 20000;
    while (edge_groups < groups) begin
      @(posedge clk);
      if (env.cycle > deadline) env.error("no drift MPR reads of rank 0 for 20,000 clocks");
    end
    read_clock = edge_group_clock;
    read_ck    = edge_group_ck;
    placed     = read_clock - 1;
    t0         = placed + EDGE_PAR_WIN + (in_window ? 0 : 1);
    start      = 4 * (t0 - 3) + 3 - (EDGE_GLITCH - 1);
    if (start - u_phy.alert_ret <= 4 * (env.cycle + 2))
      env.error($sformatf("the pulse for T0 clock %0d is placed too late at clock %0d", t0, env.cycle));
    dram.errm.force_pulse(start - u_phy.alert_ret, EDGE_CRC_PW);

    // outcome
    deadline = env.cycle + 8000;
    do begin
      read_int(status);
      if (env.cycle > deadline)
        env.error($sformatf("no replay after the pulse at DFI CK %0d, INT_STATUS 0x%08h", start, status));
    end while (!status[`SCD_INT_PAR_REPLAY] && !status[`SCD_INT_CRC_REPLAY]);
    u_apb.read(EDGE_REPLAYS, count1);
    u_apb.read(EDGE_HIST_LOG0, hist);
    edge_wait_recovery(2000, "after the replay");
    wait_clocks(64);

    if (edge_alert_ck != start)
      env.error($sformatf("the pulse planned from DFI CK %0d reached the DFI at CK %0d", start, edge_alert_ck));
    extra = edge_cmds_between(t0 - EDGE_PAR_WIN + 1, t0 + 1) - (in_window ? 1 : 0);
    env.note($sformatf("trial %s: drift MPR reads of the offset up to DFI CK %0d (clock %0d, placed in %0d), pulse of %0d CK from DFI CK %0d, T0 clock %0d, %0d other commands in the window, INT_STATUS 0x%08h, REPLAY_COUNT 0x%08h to 0x%08h, HIST_LOG0 0x%08h",
                       in_window ? "inside" : "outside", read_ck, read_clock, placed, EDGE_CRC_PW, start, t0,
                       extra, status, count0, count1, hist));
    if (extra != 0) return;
    counted = 1;

    if (in_window) begin
      if (!status[`SCD_INT_PAR_REPLAY] || status[`SCD_INT_CRC_REPLAY] ||
          count1[15:0] != count0[15:0] + 1 || count1[31:16] != count0[31:16])
        env.error($sformatf("CRC-length pulse from DFI CK %0d, T0 clock %0d, drift MPR read placed in clock %0d %s: not recovered with the parity steps (INT_STATUS 0x%08h, REPLAY_COUNT 0x%08h to 0x%08h)",
                            start, t0, placed, where, status, count0, count1));
      if (!hist[0] || hist[7:4] != EDGE_HIST_RD || hist[14:12] != EDGE_SRC_DRIFT)
        env.error($sformatf("HIST_LOG0 0x%08h after a pulse whose parity window holds only a drift MPR read placed in clock %0d (T0 clock %0d)",
                            hist, placed, t0));
    end else begin
      if (!status[`SCD_INT_CRC_REPLAY] || status[`SCD_INT_PAR_REPLAY] ||
          count1[31:16] != count0[31:16] + 1 || count1[15:0] != count0[15:0])
        env.error($sformatf("CRC-length pulse from DFI CK %0d, T0 clock %0d, last drift MPR read placed in clock %0d %s and no command in the window: not a CRC replay (INT_STATUS 0x%08h, REPLAY_COUNT 0x%08h to 0x%08h, HIST_LOG0 0x%08h)",
                            start, t0, placed, where, status, count0, count1, hist));
      if (hist[0])
        env.error($sformatf("HIST_LOG0 0x%08h names a command although the parity window of T0 clock %0d is empty",
                            hist, t0));
    end
  endtask

  task automatic test_alert_window_edge();
    scd_tb_eye eye;
    int done[2];
    int tries;
    require_build(env.cfg.build_capar && env.cfg.build_wcrc && env.cfg.build_drift,
                  "CAPAR_EN=1, WCRC_EN=1 and DRIFT_EN=1");
    env.watchdog = 200000;
    eye = scd_tb_eye::get();
    env.cfg.enable_build_features();
    env.cfg.wcrc  = 1;
    env.cfg.drift = 1;
    env.cfg.update_derived();
    dram.log_en   = 1;
    eye.enable    = 1;
    eye.noise_pct = 0;
    eye.clear_taps();
    eye.plant(env.cfg.mr[0][6][5:0]);
    bring_up();
    u_apb.write(`SCD_REG_INT_ENABLE, 32'hFFFF_FFFF);
    load_planted_taps(1);
    edge_err_window(EDGE_PAR_WIN, 21);
    u_apb.write(EDGE_DRIFT_CFG1, {4'h0, 4'(EDGE_SAMPLES), 8'h04, 8'h40, 8'h55});
    u_apb.write(DRIFT_CFG, {16'd4, 4'h0, 4'd12, 4'h0, 3'd1, 1'b1});

    done  = '{0, 0};
    tries = 0;
    while (done[0] < 2 || done[1] < 2) begin
      bit in_window, counted;
      in_window = done[1] < done[0] || (done[1] == done[0] && done[1] < 2);
      if (tries++ > 12) env.error($sformatf("only %0d outside and %0d inside trials of 12 had a clean window", done[0], done[1]));
      edge_window_trial(in_window, counted);
      if (counted) done[in_window]++;
    end

    u_apb.write(DRIFT_CFG, 32'h0);
    env.last_progress = env.cycle;
    run_random(30, 50, 3, 0, 0, 10);
    drain();
    err_report();
  endtask

  // ==========================================================================
  // Test: writes of the parity window with a short CRC window
  // ==========================================================================
  // With CRC_WIN below PAR_WIN and RETAIN 0, a WR that one device drops on a
  // parity error lies in the parity window but beyond the CRC window, and
  // the recovery must still write it again. tPAR_ALERT_ON is varied so that
  // the failing WR is placed from 7 to 10 clocks before T0.
  task automatic test_alert_edge_retain();
    bit [39:0] lines[$];
    int ages[$];
    need_alert_build();
    err_setup(0, 0);
    for (int k = 0; k < 32; k++) lines.push_back(rank_line(0, k));
    write_lines(lines);

    for (int trial = 0; trial < 24; trial++) begin
      bit [39:0] chosen[$];
      scd_tb_txn reads[$];
      longint hit_ck, t0;
      int crc_win, skip, device, alerts, age;
      crc_win = 1 + trial % 4;
      edge_err_window(EDGE_PAR_WIN, crc_win);
      dram.errm.par_alert_on = env.cfg.pl + 2 + trial % 9;
      for (int i = 0; i < 4; i++) chosen.push_back(lines[(4 * trial + 9 * i) % lines.size()]);
      skip   = env.rnd(0, 3);
      device = env.rnd(0, 8);
      alerts = edge_alerts;
      dram.errm.arm(DEV_WR, 0, one_device(device), skip);
      foreach (chosen[i]) begin
        scd_tb_txn t;
        t = env.make_write(i, 3, chosen[i], 1);
        env.push(t);
      end
      wait_armed_hit(4000, "WR of the trial");
      hit_ck = dram.errm.arm_hit_t - env.cfg.cmd_lat;
      wait_int(`SCD_INT_PAR_REPLAY, 2000, "parity error on a WR");
      u_apb.write(`SCD_REG_INT_STATUS, int_bits(`SCD_INT_PAR_REPLAY));
      if (edge_alerts == alerts) env.error("no alert pulse reached the DFI after the parity error");
      t0  = edge_t0(edge_alert_ck);
      age = int'(t0 - (hit_ck / 4 - 1));
      env.note($sformatf("trial %0d: WR at DFI CK %0d (placed in clock %0d) failing on device %0d, alert from DFI CK %0d, T0 clock %0d, age %0d clocks, CRC_WIN %0d, PAR_WIN %0d",
                         trial, hit_ck, hit_ck / 4 - 1, device, edge_alert_ck, t0, age, crc_win, EDGE_PAR_WIN));
      if (age <= crc_win || age > EDGE_PAR_WIN)
        env.error($sformatf("the failing WR is %0d clocks older than T0, outside CRC_WIN %0d to PAR_WIN %0d",
                            age, crc_win, EDGE_PAR_WIN));
      ages.push_back(age);
      drain();
      settle(300);
      push_reads(chosen, reads);
      drain();
    end
    dram.errm.par_alert_on = 0;
    env.note($sformatf("%0d trials, failing WR ages %p clocks before T0", ages.size(), ages));
    check_device_mrs("after the trials");
    err_report();
  endtask

  // ==========================================================================
  // Test: auto-precharge with tRC below tRAS + tRP
  // ==========================================================================
  // Four banks in four bank groups each take requests to a new row every
  // time, so every column command carries auto-precharge. An RDA placed
  // tRCD after its ACT precharges at ACT + tRAS, and the next ACT of the
  // bank must wait tRP after that, beyond tRC. The device model judges each
  // ACT, and the test counts the cases that reach the rule.
  function automatic int edge_ap_cases(output int wra);
    longint act[16];
    bit     held[16];
    int n;
    n   = 0;
    wra = 0;
    foreach (act[b]) begin
      act[b]  = NEVER;
      held[b] = 0;
    end
    foreach (dram.log[i]) begin
      cmd_rec_t c;
      int b;
      c = dram.log[i];
      if (c.rank != 0) continue;
      b = c.bg * 4 + c.ba;
      case (c.cmd)
        DEV_ACT: begin
          if (held[b]) n++;
          held[b] = 0;
          act[b]  = c.t;
        end
        DEV_RD: if (c.ap) held[b] = act[b] != NEVER && act[b] + env.cfg.tras > c.t + env.cfg.al + env.cfg.trtp;
        DEV_WR: if (c.ap) begin
          held[b] = act[b] != NEVER && act[b] + env.cfg.tras > c.t + env.cfg.wl() + env.cfg.wburst_ck() + env.cfg.twr;
          if (held[b]) wra++;
        end
        DEV_PRE, DEV_PREA: held[b] = 0;
        default: ;
      endcase
    end
    return n;
  endfunction

  task automatic edge_ap_phase(input int round, input bit writes);
    for (int k = 0; k < 4; k++)
      for (int i = 0; i < 12; i++) begin
        scd_tb_txn t;
        bit [39:0] a;
        a = loc_addr(0, k, k, 200 + 16 * round + i, i);
        if (writes) t = env.make_write(k, 1, a, 1);
        else t = env.make_read(k, 2, a, 1);
        env.push(t);
      end
    drain();
  endtask

  task automatic test_ap_tras_trp();
    for (int round = 0; round < 4; round++) begin
      int cases, wra;
      env.cfg.enable_build_features();
      env.cfg.trcd = 26;
      env.cfg.trp  = 25;
      env.cfg.tras = 56;
      env.cfg.trc  = env.cfg.tras + env.cfg.trp - 1 - round;
      env.cfg.trtp = 6 + round % 3;
      env.cfg.twr  = (round < 2) ? 24 : 8;
      env.cfg.update_derived();
      dram.log_en = 1;
      dram.log.delete();
      bring_up();
      env.note($sformatf("round %0d: tRCD %0d tRP %0d tRAS %0d tRC %0d tRTP %0d tWR %0d", round, env.cfg.trcd,
                         env.cfg.trp, env.cfg.tras, env.cfg.trc, env.cfg.trtp, env.cfg.twr));

      // reads, then writes, then reads of what was written
      edge_ap_phase(round, 0);
      edge_ap_phase(round, 1);
      edge_ap_phase(round, 0);
      settle(64);

      cases = edge_ap_cases(wra);
      env.note($sformatf("round %0d: %0d ACTs after an auto-precharge held by tRAS, %0d of them after a WRA", round,
                         cases, wra));
      if (cases < 16)
        env.error($sformatf("round %0d: only %0d ACTs followed an auto-precharge held by tRAS, 16 or more needed",
                            round, cases));
    end
  endtask

  // ==========================================================================
  // Registration
  // ==========================================================================
  `SCD_TB_TEST(alert_window_edge, test_alert_window_edge())
  `SCD_TB_TEST(alert_edge_retain, test_alert_edge_retain())
  `SCD_TB_TEST(ap_tras_trp,       test_ap_tras_trp())
