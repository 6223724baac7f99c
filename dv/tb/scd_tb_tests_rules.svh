// ============================================================================
// scd_tb_tests_rules.svh : port rules of training, scheduling, refresh and init
// ============================================================================

  localparam int RULES_BG         = 1;
  localparam int RULES_BA         = 2;
  localparam int RULES_ROW_STREAM = 40;
  localparam int RULES_ROW_MISS   = 41;

  // ==========================================================================
  // Tap writes after STATUS.TRAIN_DONE
  // ==========================================================================
  // Clock of the first STATUS read that returned TRAIN_DONE set, and the
  // first tap handshake after it
  longint rules_done_read;
  string  rules_tap_after;

  initial rules_done_read = NEVER;

  always @(posedge clk)
    if (rules_done_read != NEVER && rules_tap_after == "" && tap_valid && tap_ready) begin
      string kinds[6];
      kinds = '{"WLVL", "GATE", "RDQ", "WDQ", "RDOFS", "PROBE"};
      rules_tap_after = $sformatf("training wrote %s %0d to rank %0d lane %0d at clock %0d",
                                  tap_kind < 6 ? kinds[tap_kind] : "kind 6+", scd_tb_eye::signed8(tap_value),
                                  tap_rank, tap_lane, env.cycle);
    end

  // ==========================================================================
  // Common steps
  // ==========================================================================
  task automatic rules_apply(input string what);
    u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_APPLY);
    wait_apply_done(400);
    env.note($sformatf("%s applied", what));
  endtask

  // Single-line requests to a set of random lines of rank 0, so that most
  // of them need their own activate
  task automatic rules_line_traffic(input int per_port, input int lines, input int read_pct,
                                    ref scd_tb_txn reads[$]);
    int made[4];
    bit busy;
    bit [39:0] chosen[$];
    int top;
    top = 6 + env.cfg.map_pos[`SCD_MAP_FIELD_RANK];
    repeat (lines) chosen.push_back({6'h0, 28'($urandom), 6'h0} & ((40'h1 << top) - 1));
    foreach (made[p]) made[p] = 0;
    do begin
      busy = 0;
      for (int p = 0; p < 4; p++)
        if (made[p] < per_port) begin
          busy = 1;
          if (env.rd_q[p].size() + env.wr_q[p].size() < 8) begin
            scd_tb_txn t;
            bit [39:0] a;
            a = chosen[env.rnd(0, lines - 1)];
            if (env.coin(read_pct)) begin
              t = env.make_read(p, env.rnd(0, 7), a, 1);
              reads.push_back(t);
            end else begin
              t = env.make_write(p, env.rnd(0, 7), a, 1);
              if (!lines_free(t)) continue;
            end
            env.push(t);
            made[p]++;
          end
        end
      @(posedge clk);
    end while (busy);
  endtask

  function automatic longint rules_worst_wait(ref scd_tb_txn reads[$], output scd_tb_txn worst);
    longint w;
    w = 0;
    worst = null;
    foreach (reads[i])
      if (reads[i].done && reads[i].t_done - reads[i].t_issue > w) begin
        w     = reads[i].t_done - reads[i].t_issue;
        worst = reads[i];
      end
    return w;
  endfunction

  // ==========================================================================
  // Test: a second TRAIN_START while training runs
  // ==========================================================================
  // STATUS is read back to back from the second TRAIN_START on, because a
  // run that follows the first one clears TRAIN_DONE again within two
  // clocks. An APB read takes two to three clocks, so each round moves the
  // second write by one clock and the four rounds sample the end of the
  // first run in every phase.
  task automatic test_train_start_twice();
    scd_tb_eye eye;
    bit [31:0] v;
    eye = scd_tb_eye::get();
    env.watchdog = 1000000;
    env.cfg.enable_build_features();
    eye.enable    = 1;
    eye.noise_pct = 0;
    eye.clear_taps();
    eye.plant(env.cfg.mr[0][6][5:0]);
    bring_up_trained(1, 1 << STEP_DESKEW, 32'h023F0437);

    for (int round = 0; round < 4; round++) begin
      longint t_second, t_fell;
      int reads;
      rules_done_read = NEVER;
      rules_tap_after = "";
      t_fell = NEVER;
      u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_TRAIN_START);
      wait_clocks(1040 + round);
      u_apb.read(`SCD_REG_STATUS, v);
      if (v[`SCD_STAT_TRAIN_DONE] || !v[`SCD_STAT_TRAIN_BUSY])
        env.error($sformatf("STATUS 0x%08h 1040 clocks after TRAIN_START, the run is not busy", v));
      u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_TRAIN_START);
      t_second = env.cycle;

      reads = 0;
      do begin
        u_apb.read(`SCD_REG_STATUS, v);
        reads++;
        if (v[`SCD_STAT_TRAIN_DONE] && rules_done_read == NEVER) rules_done_read = env.cycle;
        if (!v[`SCD_STAT_TRAIN_DONE] && rules_done_read != NEVER && t_fell == NEVER) t_fell = env.cycle;
        if (env.cycle - t_second > 400000) env.error("STATUS.TRAIN_DONE not set 400,000 clocks after TRAIN_START");
      end while (rules_done_read == NEVER || env.cycle - rules_done_read < 3000);

      if (rules_tap_after != "")
        env.error($sformatf("STATUS.TRAIN_DONE read 1 at clock %0d, then %s (second TRAIN_START at clock %0d)",
                            rules_done_read, rules_tap_after, t_second));
      if (t_fell != NEVER)
        env.error($sformatf("STATUS.TRAIN_DONE read 1 at clock %0d and 0 again at clock %0d", rules_done_read, t_fell));
      env.note($sformatf("round %0d: second TRAIN_START at clock %0d, TRAIN_DONE read 1 at clock %0d, %0d STATUS reads",
                         round, t_second, rules_done_read, reads));
      rules_done_read = NEVER;
    end

    run_random(20, 50, 3, 0, 0, 0);
    drain();
  endtask

  // ==========================================================================
  // Test: halt flush with merge reads and reads in flight
  // ==========================================================================
  // The first rounds halt a stream of reads only. Partial writes are
  // read-modify-writes in the default build, so in the later rounds the
  // queues hold merge reads when the channel is halted. The scheduler's
  // order checker finds a failure reported twice or for a freed entry.
  task automatic rules_halt_traffic(input bit reads_only, input int lines);
    for (int k = 0; k < lines; k++) begin
      scd_tb_txn t;
      bit [39:0] a;
      a = rank_line(0, env.rnd(0, 255));
      if (reads_only || env.coin(35)) begin
        t = env.make_read(k % 4, env.rnd(0, 7), a, 1);
        t.check_data = 0;
      end else begin
        t = env.make_write(k % 4, env.rnd(0, 7), a, 1);
        t.wstrb[0] = $urandom;
        t.wstrb[1] = strb_t'(32'hFFFF_FFFF << env.rnd(1, 31));
        if (!lines_free(t)) continue;
      end
      env.push(t);
      dev_list.push_back(t);
    end
  endtask

  task automatic test_halt_flush_merge();
    err_config(0, 0);
    env.watchdog = 300000;
    bring_up();
    u_apb.write(`SCD_REG_INT_ENABLE, 32'h0);
    u_apb.write(`SCD_REG_INT_STATUS, 32'hFFFF_FFFF);

    for (int round = 0; round < 10; round++) begin
      string what;
      what = $sformatf("halt %0d, %s", round, round < 6 ? "reads only" : "partial writes");
      dev_list.delete();
      rules_halt_traffic(round < 6, 96);
      dev_all_taken(6000);
      wait_clocks(env.rnd(0, 40));
      dev_abandon(what);
      dev_reinit(what);
    end
    dev_traffic_after(40);
  endtask

  // ==========================================================================
  // Test: halt flush with reads waiting for a forward
  // ==========================================================================
  // Reads, full writes and partial writes of four lines, so that a halt
  // finds reads waiting to forward from a merged partial write while a
  // younger write of the same line is still unwritten. The flush drops that
  // write and forwards the read from the older one. A write waits until the
  // last write of its line has its B, so that the reference memory knows
  // the order of the two.
  task automatic rules_forward_traffic(input bit [39:0] lines[$], input int count);
    for (int k = 0; k < count; k++) begin
      scd_tb_txn t;
      bit [39:0] a;
      int waited;
      a = lines[env.rnd(0, lines.size() - 1)];
      if (env.coin(40)) begin
        t = env.make_read(k % 4, env.rnd(0, 7), a, 1);
        t.check_data = 0;
      end else begin
        t = env.make_write(k % 4, env.rnd(0, 7), a, 1);
        if (env.coin(60)) begin
          t.wstrb[0] = $urandom;
          t.wstrb[1] = strb_t'(32'hFFFF_FFFF << env.rnd(1, 31));
        end
        waited = 0;
        while (!lines_free(t) && waited < 400) begin
          @(posedge clk);
          waited++;
        end
        if (!lines_free(t)) continue;
      end
      env.push(t);
      dev_list.push_back(t);
      if (env.coin(25)) wait_clocks(env.rnd(1, 6));
    end
  endtask

  task automatic test_halt_flush_forward();
    bit [39:0] lines[$];
    err_config(0, 0);
    bring_up();
    u_apb.write(`SCD_REG_INT_ENABLE, 32'h0);
    u_apb.write(`SCD_REG_INT_STATUS, 32'hFFFF_FFFF);
    for (int k = 0; k < 4; k++) lines.push_back(rank_line(0, 7 * k));

    for (int round = 0; round < 12; round++) begin
      string what;
      what = $sformatf("halt %0d", round);
      dev_list.delete();
      rules_forward_traffic(lines, 64);
      dev_all_taken(6000);
      wait_clocks(env.rnd(0, 12));
      env.note($sformatf("%s: ABANDON written at clock %0d, %0d requests open", what, env.cycle, env.pending()));
      dev_abandon(what);
      dev_reinit(what);
    end
    dev_traffic_after(40);
  endtask

  // ==========================================================================
  // Test: a late row miss among older reads of its bank
  // ==========================================================================
  // Ports 1 to 3 keep 32 reads each open to one row, so the read queue
  // stays full and the streamed reads turn late as well. Once a read of
  // port 0 to another row of that bank is late, the older reads of the open
  // row go first and the miss is activated next, so the bank opens the
  // streamed row at most once more, plus once for every REF in between.
  task automatic rules_row_stream(input int bg, input int ba, input int row);
    int col;
    col = 0;
    while (!gen_stop) begin
      for (int p = 1; p < 4; p++)
        if (env.rd_q[p].size() + env.rd_open[p] < 32) begin
          scd_tb_txn t;
          t = env.make_read(p, env.rnd(0, 7), loc_addr(0, bg, ba, row, col % 128), 1);
          env.push(t);
          col++;
        end
      @(posedge clk);
    end
  endtask

  // Six reads of the other row from port 0, one at a time, under the stream
  task automatic rules_misses(input int limit, ref scd_tb_txn misses[$]);
    misses.delete();
    gen_stop = 0;
    fork
      rules_row_stream(RULES_BG, RULES_BA, RULES_ROW_STREAM);
    join_none
    wait_clocks(300);
    for (int k = 0; k < 6; k++) begin
      scd_tb_txn m;
      m = env.make_read(0, 1, loc_addr(0, RULES_BG, RULES_BA, RULES_ROW_MISS, k), 1);
      env.push(m);
      misses.push_back(m);
      while (!m.done) begin
        @(posedge clk);
        if (m.t_issue != 0 && env.cycle - m.t_issue > limit)
          env.error($sformatf("read of row 0x%0h (AR at clock %0d) not done after %0d clocks behind reads of row 0x%0h, SCH0.AGE_CAP %0d",
                              RULES_ROW_MISS, m.t_issue, limit, RULES_ROW_STREAM, env.cfg.age_cap));
      end
      wait_clocks(40);
    end
    gen_stop = 1;
    drain();
  endtask

  function automatic void rules_thrash_check(ref scd_tb_txn misses[$]);
    int late;
    late = 0;
    foreach (misses[k]) begin
      longint late_ck, miss_ck;
      int reopened, refs;
      late_ck  = 4 * (misses[k].t_issue + env.cfg.age_cap + 16) + env.cfg.cmd_lat;
      miss_ck  = NEVER;
      reopened = 0;
      refs     = 0;
      foreach (dram.log[i]) begin
        cmd_rec_t c;
        c = dram.log[i];
        if (c.rank != 0 || c.t < late_ck) continue;
        if (c.cmd == DEV_REF) refs++;
        if (c.cmd != DEV_ACT || c.bg != RULES_BG || c.ba != RULES_BA) continue;
        if (c.row == RULES_ROW_MISS) begin
          miss_ck = c.t;
          break;
        end
        if (c.row == RULES_ROW_STREAM) reopened++;
      end
      if (miss_ck == NEVER) continue;
      late++;
      env.note($sformatf("AGE_CAP %0d, late miss %0d: AR at clock %0d, done after %0d clocks, row 0x%0h opened %0d times while it was late",
                         env.cfg.age_cap, k, misses[k].t_issue, misses[k].t_done - misses[k].t_issue, RULES_ROW_STREAM,
                         reopened));
      if (reopened > 1 + refs)
        env.error($sformatf("row thrash: read of row 0x%0h (AR at clock %0d, SCH0.AGE_CAP %0d) late from DRAM CK %0d, bank BG%0d BA%0d opened row 0x%0h %0d times before its ACT at CK %0d, %0d REF between, read done after %0d clocks",
                            RULES_ROW_MISS, misses[k].t_issue, env.cfg.age_cap, late_ck, RULES_BG, RULES_BA,
                            RULES_ROW_STREAM, reopened, miss_ck, refs, misses[k].t_done - misses[k].t_issue));
    end
    if (late == 0)
      env.error($sformatf("no read of the other row turned late with SCH0.AGE_CAP %0d, the stream did not hold it back",
                          env.cfg.age_cap));
  endfunction

  task automatic rules_age_cap(input int cap);
    u_apb.write(`SCD_REG_SCH0, {cap[15:0], env.cfg.wr_lo[7:0], env.cfg.wr_hi[7:0]});
    rules_apply($sformatf("SCH0.AGE_CAP %0d", cap));
    env.cfg.age_cap = cap;
  endtask

  // AGE_CAP 64 is run as well, because with 128 the stream often drains the
  // reads older than the miss before the miss turns late.
  task automatic test_late_row_thrash();
    scd_tb_txn misses[$];
    env.cfg.enable_build_features();
    env.cfg.age_cap = 128;
    dram.log_en = 1;
    bring_up();
    rules_misses(4000, misses);
    rules_thrash_check(misses);
    rules_age_cap(64);
    rules_misses(4000, misses);
    rules_thrash_check(misses);
  endtask

  // ==========================================================================
  // Test: SCH0.AGE_CAP 0
  // ==========================================================================
  // With every entry late from its insert, service is oldest first within a
  // direction. The first bound covers both full queues and the four port
  // buffers served ahead of a read at tFAW pace, with room to spare. The
  // second covers a full read queue of row hits ahead of a row miss.
  localparam int RULES_AGE_ZERO_WAIT = 5000;
  localparam int RULES_AGE_ZERO_MISS = 2000;

  task automatic test_age_cap_zero();
    scd_tb_txn reads[$], misses[$], worst;
    longint wait_max;
    env.cfg.enable_build_features();
    bring_up();
    rules_age_cap(0);
    rules_line_traffic(400, 1024, 60, reads);
    drain();
    wait_max = rules_worst_wait(reads, worst);
    env.note($sformatf("%0d reads, longest AR to last R %0d clocks", reads.size(), wait_max));
    if (wait_max > RULES_AGE_ZERO_WAIT)
      env.error($sformatf("with SCH0.AGE_CAP 0 a read waited %0d clocks from AR to its last R beat, bound %0d: %s",
                          wait_max, RULES_AGE_ZERO_WAIT, worst.describe()));
    rules_misses(RULES_AGE_ZERO_MISS, misses);
    wait_max = rules_worst_wait(misses, worst);
    env.note($sformatf("row misses behind a stream of row hits waited at most %0d clocks", wait_max));
  endtask

  // ==========================================================================
  // Test: REF2.PULLIN above 8 in 2x mode
  // ==========================================================================
  // The nominal schedule puts REF k of rank 0 at k intervals after its
  // power-up ZQCL, which is never later than the controller's own schedule,
  // so the count below never overstates the pull-in.
  task automatic test_refresh_pullin_2x();
    int limit, ahead, worst;
    longint worst_ck;
    env.cfg.enable_build_features();
    env.cfg.fgr    = 1;
    env.cfg.pullin = 14;
    bring_up();
    limit    = 8 << env.cfg.fgr;
    worst    = 0;
    worst_ck = 0;
    repeat (3 * env.cfg.trefi / 4 / 8) begin
      wait_clocks(8);
      ahead = dfi_ref_ck[0].size() - ref_due_count(0, 0, 4 * env.cycle + 4);
      if (ahead > worst) begin
        worst    = ahead;
        worst_ck = 4 * env.cycle;
      end
    end
    env.note($sformatf("%0d REF at the DFI, at most %0d ahead of the 2x schedule", dfi_ref_ck[0].size(), worst));
    if (worst > limit)
      env.error($sformatf("rank 0 ran %0d REFs ahead of its 2x schedule at DFI CK %0d with REF2.PULLIN %0d, JESD79-4 allows %0d",
                          worst, worst_ck, env.cfg.pullin, limit));
    env.last_progress = env.cycle;
    run_random(20, 50, 3, 0, 0, 10);
    drain();
  endtask

  // ==========================================================================
  // Test: MRS only while the rank is in PDA mode
  // ==========================================================================
  // Rows are left open by traffic first. The device model fails any other
  // command to a device in PDA mode.
  task automatic test_pda_only_mrs();
    bit [17:0] mr3_pda, mr6_a, mr6_b;
    env.cfg.enable_build_features();
    env.cfg.page_to = 2000;
    bring_up();
    run_random(20, 50, 3, 0, 0, 0);
    drain();
    mr3_pda = env.cfg.mr[0][3] | (18'h1 << MR3_PDA);
    mr6_a   = env.cfg.mr[0][6] ^ 18'h00025;
    mr6_b   = env.cfg.mr[0][6] ^ 18'h0000A;
    mrs_cmd(0, 3, mr3_pda, 1'b0);
    if (!dram.pda_mode(0)) env.error("MR3 write with the PDA bit did not reach the devices");
    u_apb.write(`SCD_REG_PDA_MASK, 32'h0A2);
    mrs_cmd(0, 6, mr6_a, 1'b1);
    u_apb.write(`SCD_REG_PDA_MASK, 32'h104);
    mrs_cmd(0, 6, mr6_b, 1'b1);
    u_apb.write(`SCD_REG_PDA_MASK, 32'h1FF);
    mrs_cmd(0, 3, env.cfg.mr[0][3], 1'b1);

    for (int d = 0; d < 9; d++) begin
      bit [17:0] want;
      want = (d == 1 || d == 5 || d == 7) ? mr6_a : (d == 2 || d == 8) ? mr6_b : env.cfg.mr[0][6];
      if (dram.mr[0][d][6] != want)
        env.error($sformatf("device %0d MR6 0x%05h after the PDA writes, expected 0x%05h", d, dram.mr[0][d][6], want));
    end
    expect_rank_mr(0, 3, env.cfg.mr[0][3], "after PDA exit");
    run_random(20, 50, 3, 0, 0, 0);
    drain();
  endtask

  // ==========================================================================
  // Test: re-initialization with a PHY that initializes again
  // ==========================================================================
  task automatic test_reinit_phy_ready();
    env.cfg.enable_build_features();
    env.cfg.reset_low_clk = 16;
    dram.log_en        = 1;
    u_phy.reinit_delay = 5;
    bring_up();
    run_random(30, 50, 3, 0, 0, 10);
    drain();
    settle(64);
    dev_reinit("re-initialization with the PHY ready 5 clocks after init_start");
    run_random(30, 50, 3, 0, 0, 10);
    drain();
  endtask

  // ==========================================================================
  // Test: applies that raise DRAM timings under traffic
  // ==========================================================================
  // The device model takes the new values in the clock that the apply
  // interrupt is seen. The DFI is quiet from two clocks before that to one
  // after it, so every command checked against the new values was placed
  // after the load, and it is measured against every earlier command.
  //
  // Lines of four banks of rank 0 and 64 rows, so that the requests held at
  // the ports during an apply are row misses to the banks of the last
  // activates. tRC and tRAS grow faster than tRCD, so that their timers run
  // on past the quiet clocks of the safe point. A breach is still a matter
  // of timing, so the builds run at different seeds.
  task automatic rules_bank_traffic();
    while (!gen_stop) begin
      for (int p = 0; p < 4; p++)
        if (env.rd_q[p].size() + env.wr_q[p].size() < 4) begin
          scd_tb_txn t;
          bit [39:0] a;
          a = loc_addr(0, env.rnd(0, 1), env.rnd(0, 1), env.rnd(0, 63), env.rnd(0, 127));
          if (env.coin(50)) t = env.make_read(p, env.rnd(0, 7), a, 1);
          else begin
            t = env.make_write(p, env.rnd(0, 7), a, 1);
            if (!lines_free(t)) continue;
          end
          env.push(t);
        end
      @(posedge clk);
    end
  endtask

  task automatic test_apply_timing_raise();
    env.cfg.enable_build_features();
    bring_up();
    u_apb.write(`SCD_REG_INT_ENABLE, 32'h1 << `SCD_INT_APPLY_DONE);
    gen_stop = 0;
    fork
      rules_bank_traffic();
    join_none

    for (int round = 0; round < 10; round++) begin
      int trcd, trp, tras, trc, trtp, twr, tccd_l;
      wait_clocks(600);
      trcd   = env.cfg.trcd + 1;
      trp    = env.cfg.trp + 2;
      tras   = env.cfg.tras + 6;
      trc    = env.cfg.trc + 10;
      trtp   = env.cfg.trtp + 1;
      twr    = env.cfg.twr + 6;
      tccd_l = env.cfg.tccd_l + 1;
      clear_interrupts();
      u_apb.write(`SCD_REG_TIM0, pack4(trcd, trp, tras, trc));
      u_apb.write(`SCD_REG_TIM1, pack4(trtp, twr, env.cfg.tccd_s, tccd_l));
      u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_APPLY);
      while (!irq) @(posedge clk);
      env.cfg.trcd   = trcd;
      env.cfg.trp    = trp;
      env.cfg.tras   = tras;
      env.cfg.trc    = trc;
      env.cfg.trtp   = trtp;
      env.cfg.twr    = twr;
      env.cfg.tccd_l = tccd_l;
      env.note($sformatf("apply %0d at clock %0d: tRCD %0d tRP %0d tRAS %0d tRC %0d tRTP %0d tWR %0d tCCD_L %0d", round,
                         env.cycle, trcd, trp, tras, trc, trtp, twr, tccd_l));
      wait_apply_done(100);
      expect_reg(`SCD_REG_TIM0 + ACTIVE_OFFSET, '1, pack4(trcd, trp, tras, trc), "TIM0 active copy after APPLY");
      expect_reg(`SCD_REG_TIM1 + ACTIVE_OFFSET, '1, pack4(trtp, twr, env.cfg.tccd_s, tccd_l),
                 "TIM1 active copy after APPLY");
    end
    gen_stop = 1;
    drain();
  endtask

  // ==========================================================================
  // Test: a PHY update held for 4,600 clocks under reads
  // ==========================================================================
  task automatic test_phyupd_long_hold();
    int resp;
    longint t_drop;
    env.cfg.enable_build_features();
    bring_up();
    cov_upd_check = 1;
    gen_stop = 0;
    fork
      run_random(100000, 70, 3, 0, 0, 10);
    join_none
    wait_clocks(1500);

    u_phy.dfi_phyupd_type = 2'd0;
    u_phy.dfi_phyupd_req  = 1'b1;
    resp = 0;
    do begin
      @(posedge clk);
      resp++;
    end while (!dfi_phyupd_ack && resp <= 4 * env.cfg.pupd_resp);
    if (resp > env.cfg.pupd_resp)
      env.error($sformatf("dfi_phyupd_ack came %0d clocks after the request, DFI3.PUPD_RESP is %0d", resp, env.cfg.pupd_resp));
    wait_clocks(4600 - resp);
    u_phy.dfi_phyupd_req = 1'b0;
    t_drop = env.cycle;
    env.note($sformatf("dfi_phyupd_req dropped at clock %0d after 4,600 clocks, %0d requests open", t_drop, env.pending()));

    wait_clocks(1000);
    gen_stop = 1;
    while (env.pending() != 0) begin
      @(posedge clk);
      if (env.cycle - t_drop > 6000)
        env.error($sformatf("%0d requests still open 6,000 clocks after the update ended,%s", env.pending(),
                            env.open_summary()));
    end
    cov_upd_check = 0;
  endtask

  // ==========================================================================
  // Registration
  // ==========================================================================
  `SCD_TB_TEST(train_start_twice,   test_train_start_twice())
  `SCD_TB_TEST(halt_flush_merge,    test_halt_flush_merge())
  `SCD_TB_TEST(halt_flush_forward,  test_halt_flush_forward())
  `SCD_TB_TEST(late_row_thrash,     test_late_row_thrash())
  `SCD_TB_TEST(age_cap_zero,        test_age_cap_zero())
  `SCD_TB_TEST(refresh_pullin_2x,   test_refresh_pullin_2x())
  `SCD_TB_TEST(pda_only_mrs,        test_pda_only_mrs())
  `SCD_TB_TEST(reinit_phy_ready,    test_reinit_phy_ready())
  `SCD_TB_TEST(apply_timing_raise,  test_apply_timing_raise())
  `SCD_TB_TEST(phyupd_long_hold,    test_phyupd_long_hold())
