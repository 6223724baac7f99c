// ============================================================================
// scd_tb_tests_cover.svh : directed tests of unhit cover points
// ============================================================================

  localparam bit [11:0] COV_REG_ERR_LIMIT  = 12'h20C;
  localparam bit [11:0] COV_REG_ERR_STATUS = 12'h214;
  localparam bit [11:0] COV_REG_REPLAYS    = 12'h21C;
  localparam bit [11:0] COV_REG_DRIFT_CFG1 = 12'h704;

  // ==========================================================================
  // DFI update monitor
  // ==========================================================================
  // While an update is acknowledged the DFI must carry no command and no
  // data, because the PHY may be retraining its delay lines.
  bit     cov_upd_check;
  int     cov_ctrlupd_count;
  int     cov_ctrlupd_len;
  int     cov_ctrlupd_min_len;
  int     cov_ctrlupd_max_len;

  always @(posedge clk) begin
    if (cov_upd_check && rst_n) begin
      if ((dfi_ctrlupd_req && dfi_ctrlupd_ack) || (dfi_phyupd_req && dfi_phyupd_ack)) begin
        if (dfi_cs_n != '1) env.error($sformatf("DFI command (CS_n 0x%0h) during an acknowledged update", dfi_cs_n));
        if (dfi_wrdata_en != '0) env.error("dfi_wrdata_en high during an acknowledged update");
        if (dfi_rddata_en != '0) env.error("dfi_rddata_en high during an acknowledged update");
        if (dfi_rddata_valid != '0) env.error("read data returned during an acknowledged update");
      end
      if (dfi_ctrlupd_req) begin
        cov_ctrlupd_len++;
      end else if (cov_ctrlupd_len > 0) begin
        cov_ctrlupd_count++;
        if (cov_ctrlupd_len < cov_ctrlupd_min_len) cov_ctrlupd_min_len = cov_ctrlupd_len;
        if (cov_ctrlupd_len > cov_ctrlupd_max_len) cov_ctrlupd_max_len = cov_ctrlupd_len;
        cov_ctrlupd_len = 0;
      end
    end
  end

  // ==========================================================================
  // Refresh gap monitor at the DFI, rank 0
  // ==========================================================================
  bit     cov_ref_watch;
  longint cov_ref_last_ck;
  longint cov_ref_gap_max;

  always @(posedge clk) begin
    if (cov_ref_watch && rst_n)
      for (int p = 0; p < 4; p++)
        if (!dfi_cs_n[p*RANKS] && dfi_cke[p*RANKS] && dfi_act_n[p] && !dfi_ras_n[p] && !dfi_cas_n[p] && dfi_we_n[p]) begin
          if (cov_ref_last_ck >= 0 && 4 * env.cycle + p - cov_ref_last_ck > cov_ref_gap_max)
            cov_ref_gap_max = 4 * env.cycle + p - cov_ref_last_ck;
          cov_ref_last_ck = 4 * env.cycle + p;
        end
  end

  // ==========================================================================
  // Test: WRAP of 16 beats, a whole 4 KB page and exclusive access
  // ==========================================================================
  task automatic test_cover_axi_bursts();
    scd_tb_txn t;
    bit [39:0] base;
    env.cfg.enable_build_features();
    bring_up();
    random_backpressure(30, 90);
    base = 40'h0A_0000;

    // every WRAP length from a start in each half of a line
    for (int k = 0; k < 16; k++) begin
      int lens[4] = '{1, 3, 7, 15};
      t = env.make_write(k % 4, 1, base + 40'h200 * k + 32 * (k % 16), lens[k % 4]);
      t.burst = `SCD_BURST_WRAP;
      env.push(t);
    end
    drain();
    for (int k = 0; k < 16; k++) begin
      int lens[4] = '{1, 3, 7, 15};
      t = env.make_read((k + 1) % 4, 2, base + 40'h200 * k + 32 * ((k * 5) % 16), lens[(k + 1) % 4]);
      t.burst = `SCD_BURST_WRAP;
      env.push(t);
    end
    drain();

    // INCR over a whole 4 KB page, written and read back from other ports
    for (int p = 0; p < 2; p++) begin
      t = env.make_write(p, 3, base + 40'h1_0000 + 40'h1000 * p, 127);
      env.push(t);
    end
    drain();
    for (int p = 0; p < 2; p++) begin
      t = env.make_read(p + 2, 4, base + 40'h1_0000 + 40'h1000 * p, 127);
      env.push(t);
    end
    drain();

    // more write bursts than a port holds, with every B held back
    begin
      int accepted;
      env.max_open      = 40;
      env.bready_pct[3] = 0;
      for (int k = 0; k < 40; k++) begin
        t = env.make_write(3, 7, base + 40'h3_0000 + 64 * k, 1);
        env.push(t);
      end
      accepted = 0;
      repeat (1500) begin
        @(posedge clk);
        if (awvalid[3] && awready[3]) accepted++;
      end
      if (accepted > 32) env.error($sformatf("port 3 took %0d write bursts with no B sent, it holds 32", accepted));
      env.bready_pct[3] = 100;
      drain();
      env.max_open = 32;
    end

    // exclusive accesses are performed as normal ones and answered OKAY
    for (int p = 0; p < 4; p++) begin
      t = env.make_write(p, 5, base + 40'h2_0000 + 64 * p, 1);
      t.lock = 1;
      env.push(t);
      t = env.make_read(p, 6, base + 40'h2_0000 + 64 * ((p + 1) % 4), 1);
      t.lock = 1;
      env.push(t);
    end
    drain();
    full_backpressure_off();
  endtask

  // ==========================================================================
  // Test: refreshes pulled in while the rank is idle
  // ==========================================================================
  task automatic test_cover_refresh_pullin();
    longint n0;
    int intervals, extra;
    env.cfg.enable_build_features();
    env.cfg.pullin = 4;
    bring_up();
    run_random(20, 50, 3, 0, 0, 10);
    settle(64);

    intervals = 12;
    n0 = dram.n_ref;
    wait_clocks(intervals * env.cfg.trefi / 4);
    extra = int'(dram.n_ref - n0) - intervals;
    env.note($sformatf("%0d REF in %0d idle tREFI with REF2.PULLIN %0d", dram.n_ref - n0, intervals, env.cfg.pullin));
    if (extra < -1 || extra > env.cfg.pullin + 1)
      env.error($sformatf("%0d REF in %0d idle tREFI, expected %0d to %0d", dram.n_ref - n0, intervals,
                          intervals - 1, intervals + env.cfg.pullin + 1));

    // the pulled-in credit is spent under traffic, and the progress
    // watchdog starts here because nothing was open during the idle window
    env.last_progress = env.cycle;
    random_backpressure(50, 100);
    run_random(150, 50, 7, 0, 0, 10);
    drain();
    full_backpressure_off();
  endtask

  // ==========================================================================
  // Test: self-refresh entered after idle clocks and left on a request
  // ==========================================================================
  task automatic test_cover_sr_idle();
    scd_tb_txn w, r;
    longint sre0;
    env.cfg.enable_build_features();
    env.cfg.sr_idle_en = 1;
    env.cfg.sr_idle    = 256;
    bring_up();
    w = env.make_write(0, 1, 40'h0B_0000, 1);
    env.push(w);
    run_random(30, 50, 3, 0, 0, 10);
    drain();

    for (int round = 0; round < 3; round++) begin
      sre0 = dram.n_sre;
      poll_status(2, 1'b1, 400, "self-refresh after REF1.SR_IDLE idle clocks");
      wait_clocks(16);
      if (!dram.sr[0] || dram.n_sre == sre0) env.error("STATUS shows self-refresh but the device saw no SRE");
      wait_clocks(2 * env.cfg.trefi / 4);
      if (!dram.sr[0]) env.error("the rank left self-refresh with no request");
      r = env.make_read(1 + round % 3, 2, 40'h0B_0000, 1);
      env.push(r);
      wait_done(r);
      if (dram.sr[0]) env.error("a read completed while the device is in self-refresh");
      run_random(20, 50, 3, 0, 0, 10);
      drain();
    end
  endtask

  // ==========================================================================
  // Test: controller and PHY update handshakes under traffic
  // ==========================================================================
  task automatic test_cover_dfi_update();
    int cupd_int, cupd_min, cupd_max, resp;
    env.cfg.enable_build_features();
    env.cfg.cupd_int  = 400;
    env.cfg.cupd_min  = 6;
    env.cfg.cupd_max  = 24;
    env.cfg.pupd_resp = 48;
    bring_up();
    cov_ctrlupd_min_len = 1 << 30;
    cov_ctrlupd_max_len = 0;
    cov_upd_check       = 1;

    // controller updates in idle gaps of random traffic
    random_backpressure(50, 100);
    run_random(150, 50, 7, 0, 0, 10);
    drain();
    wait_clocks(3 * env.cfg.cupd_int);
    env.note($sformatf("%0d controller updates, %0d to %0d clocks long", cov_ctrlupd_count,
                       cov_ctrlupd_min_len, cov_ctrlupd_max_len));
    if (cov_ctrlupd_count == 0) env.error("no dfi_ctrlupd_req in idle time of three DFI2.CUPD_INT");
    else if (cov_ctrlupd_min_len < env.cfg.cupd_min || cov_ctrlupd_max_len > env.cfg.cupd_max + 1)
      env.error($sformatf("dfi_ctrlupd_req held %0d to %0d clocks, DFI2 asks for %0d to %0d",
                          cov_ctrlupd_min_len, cov_ctrlupd_max_len, env.cfg.cupd_min, env.cfg.cupd_max));

    // PHY updates requested in the middle of traffic
    gen_stop = 0;
    fork
      run_random(100000, 50, 7, 0, 0, 10);
    join_none
    for (int k = 0; k < 4; k++) begin
      wait_clocks(300 + 97 * k);
      u_phy.dfi_phyupd_type = 2'(k);
      u_phy.dfi_phyupd_req  = 1'b1;
      resp = 0;
      do begin
        @(posedge clk);
        resp++;
      end while (!dfi_phyupd_ack && resp <= 4 * env.cfg.pupd_resp);
      if (resp > env.cfg.pupd_resp)
        env.error($sformatf("dfi_phyupd_ack came %0d clocks after the request, DFI3.PUPD_RESP is %0d",
                            resp, env.cfg.pupd_resp));
      wait_clocks(40);
      u_phy.dfi_phyupd_req = 1'b0;
      resp = 0;
      while (dfi_phyupd_ack && resp < 8) begin
        @(posedge clk);
        resp++;
      end
      if (dfi_phyupd_ack) env.error("dfi_phyupd_ack still high 8 clocks after the request dropped");
    end
    gen_stop = 1;
    drain();
    cov_upd_check = 0;
    full_backpressure_off();
  endtask

  // ==========================================================================
  // Test: INT_STATUS.REPLAY_LIMIT from a write CRC replay
  // ==========================================================================
  task automatic test_cover_replay_limit();
    bit [31:0] v;
    require_build(env.cfg.build_wcrc, "WCRC_EN=1");
    err_setup(0, 1);
    u_apb.write(COV_REG_ERR_LIMIT, {16'h0, 8'd4, 8'd1});
    expect_int(`SCD_INT_REPLAY_LIMIT, 1'b0, "before any replay");
    fork
      rank_traffic(0, 300, 40);
    join_none
    wait_clocks(300);
    u_phy.wr_flip_lanes.push_back(5);
    wait_int(`SCD_INT_CRC_REPLAY, 400, "CRC error on lane 5");
    wait_int(`SCD_INT_REPLAY_LIMIT, 40, "one replay against ERR_LIMIT.REPLAY of 1");
    u_apb.read(COV_REG_ERR_STATUS, v);
    env.note($sformatf("ERR_STATUS 0x%08h after the replay", v));
    drain();
    settle(600);
    u_apb.read(COV_REG_REPLAYS, v);
    if (v[31:16] == 0) env.error($sformatf("REPLAY_COUNT 0x%08h counts no CRC replay", v));
    err_report();
  endtask

  // ==========================================================================
  // Test: requests served by the age cap
  // ==========================================================================
  task automatic test_cover_sched_age();
    env.cfg.enable_build_features();
    env.cfg.age_cap = 24;
    env.cfg.page_to = 200;
    bring_up();
    random_backpressure(60, 100);
    run_random(250, 60, 7, 0, 0, 15);
    drain();
    full_backpressure_off();
  endtask

  // ==========================================================================
  // Test: parity errors on the MPR reads of drift measurements
  // ==========================================================================
  task automatic test_cover_alert_drift();
    bit [31:0] v;
    longint mpr0;
    require_build(env.cfg.build_capar && env.cfg.build_drift, "CAPAR_EN=1 and DRIFT_EN=1");
    env.watchdog = 400000;
    bring_up_drift(4, 1);
    u_apb.write(`SCD_REG_INT_ENABLE, 32'hFFFF_FFFF);

    for (int round = 0; round < 2; round++) begin
      do u_apb.read(DRIFT_STATUS, v); while (!v[0]);
      wait_clocks(env.rnd(4, 40));
      dram.errm.arm(DEV_RD, 0, one_device(2 + 3 * round));
      wait_armed_hit(4000, "MPR read of a drift measurement");
      wait_int(`SCD_INT_PAR_REPLAY, 400, "parity error on a drift MPR read");
      u_apb.write(`SCD_REG_INT_STATUS, 32'h1 << `SCD_INT_PAR_REPLAY);

      // the measurement starts again and traffic still reads what it wrote
      mpr0 = dram.n_mpr_rd[0];
      wait_clocks(20 * 64 + 4000);
      if (dram.n_mpr_rd[0] == mpr0) env.error("drift did not measure again after the parity replay");
      env.last_progress = env.cycle;
      run_random(40, 50, 3, 0, 0, 10);
      drain();
    end
    u_apb.read(COV_REG_REPLAYS, v);
    if (v[15:0] < 2) env.error($sformatf("REPLAY_COUNT 0x%08h shows fewer than the 2 planted parity replays", v));
    err_report();
  endtask

  // ==========================================================================
  // Test: a parity error on an MPR read of a training step
  // ==========================================================================
  // The flip is armed once the sweeps have placed 700 MPR reads, inside the
  // GATE or DESKEW sweep. The step starts again without a retry, so every
  // trained delay must still match its planted centre.
  task automatic test_cover_alert_train();
    scd_tb_eye eye;
    bit [31:0] v;
    require_build(env.cfg.build_capar, "CAPAR_EN=1");
    eye = scd_tb_eye::get();
    env.watchdog = 1500000;
    env.cfg.enable_build_features();
    eye.enable    = 1;
    eye.noise_pct = 0;
    eye.clear_taps();
    eye.plant(env.cfg.mr[0][6][5:0]);
    fork
      begin
        while (dram.n_mpr_rd[0] < 700) @(posedge clk);
        dram.errm.arm(DEV_RD, 0, one_device(3));
      end
    join_none
    bring_up_trained(1, 4'hF, 32'h023F0437);
    if (dram.errm.n_par_err == 0) env.error("the armed parity error never reached an MPR read of training");
    u_apb.read(COV_REG_REPLAYS, v);
    if (v[15:0] == 0) env.error($sformatf("REPLAY_COUNT 0x%08h counts no parity replay", v));
    u_apb.read(fail_addr(0, 1), v);
    if (v != 0) env.error($sformatf("GATE failure codes 0x%08h after the restarted step", v));
    u_apb.read(fail_addr(0, 2), v);
    if (v != 0) env.error($sformatf("DESKEW failure codes 0x%08h after the restarted step", v));

    for (int l = 0; l < LANES; l++) begin
      if (iabs(eye.gate[0][l] - eye.gate_centre[0][l]) > 2)
        env.error($sformatf("lane %0d GATE tap %0d, planted %0d", l, eye.gate[0][l], eye.gate_centre[0][l]));
      for (int b = 0; b < 8; b++)
        if (iabs(eye.rdq[0][l][b] - eye.rd_centre[0][l][b]) > 2)
          env.error($sformatf("lane %0d bit %0d RDQ tap %0d, planted %0d", l, b, eye.rdq[0][l][b],
                              eye.rd_centre[0][l][b]));
    end

    // traffic over the trained channel
    eye.data_samples  = 0;
    eye.data_misses   = 0;
    env.last_progress = env.cycle;
    run_random(60, 50, 3, 0, 0, 10);
    drain();
    settle(64);
    if (eye.data_misses != 0)
      env.error($sformatf("%0d of %0d data samples fell outside the trained eyes", eye.data_misses, eye.data_samples));
    err_report();
  endtask

  // ==========================================================================
  // Test: urgent refresh during drift measurements
  // ==========================================================================
  // A short tREFI and the longest measurement (RANGE 15, 15 samples) make
  // every measurement outlast the two tREFI of postponement it starts with.
  task automatic test_cover_drift_urgent();
    bit [31:0] v;
    longint ref0;
    require_build(env.cfg.build_drift, "DRIFT_EN=1");
    env.watchdog = 400000;
    env.cfg.trefi = 2400;
    bring_up_drift(4, 1);
    u_apb.write(COV_REG_DRIFT_CFG1, {4'd15, 8'd4, 8'h40, 8'h55});
    u_apb.write(DRIFT_CFG, {16'd4, 4'h0, 4'd15, 4'h0, 3'd1, 1'b1});

    // enable state as drift sees it, then the status once a tREFI
    u_apb.read(`SCD_REG_STATUS, v);
    env.note($sformatf("STATUS 0x%08h, TRAIN_DONE %0d", v, v[`SCD_STAT_TRAIN_DONE]));
    u_apb.read(`SCD_REG_FEATURE + 12'h800, v);
    env.note($sformatf("active FEATURE 0x%08h, DRIFT %0d", v, v[`SCD_FEAT_DRIFT]));
    u_apb.read(DRIFT_CFG, v);
    env.note($sformatf("DRIFT_CFG 0x%08h", v));

    ref0 = dram.n_ref;
    for (int i = 0; i < 12; i++) begin
      wait_clocks(env.cfg.trefi / 4);
      u_apb.read(DRIFT_STATUS, v);
      env.note($sformatf("tREFI %0d: DRIFT_STATUS 0x%08h, %0d REF, %0d MPR reads", i + 1, v, dram.n_ref - ref0,
                         dram.n_mpr_rd[0]));
    end
    env.note($sformatf("DRIFT_STATUS 0x%08h, %0d REF in 12 tREFI", v, dram.n_ref - ref0));
    if (v[15:8] == 0) env.error("no drift measurement was stopped although none fits in two tREFI");
    if (dram.n_ref - ref0 < 10) env.error($sformatf("%0d REF in 12 tREFI while drift measured", dram.n_ref - ref0));

    env.last_progress = env.cycle;
    run_random(60, 50, 3, 0, 0, 10);
    drain();
    u_apb.write(DRIFT_CFG, 32'h0);
  endtask

  // ==========================================================================
  // Test: refreshes postponed under a queue that never empties
  // ==========================================================================
  task automatic test_cover_refresh_postpone();
    env.cfg.enable_build_features();
    env.watchdog = 300000;
    bring_up();
    full_backpressure_off();
    cov_ref_last_ck = -1;
    cov_ref_gap_max = 0;
    cov_ref_watch   = 1;
    gen_stop = 0;
    fork
      begin
        while (!gen_stop) begin
          for (int p = 0; p < 4; p++)
            while (env.rd_q[p].size() + env.wr_q[p].size() < 16) begin
              scd_tb_txn t;
              bit [39:0] a;
              int top;
              top = 6 + env.cfg.map_pos[`SCD_MAP_FIELD_RANK];
              a = {6'h0, 28'($urandom), 6'h0} & ((40'h1 << top) - 1);
              if (env.coin(67)) t = env.make_read(p, env.rnd(0, 7), a, env.rnd(0, 3) * 2 + 1);
              else begin
                t = env.make_write(p, env.rnd(0, 7), a, 1);
                if (!lines_free(t)) continue;
              end
              fit_page(t);
              env.push(t);
            end
          @(posedge clk);
        end
      end
    join_none
    wait_clocks(12 * env.cfg.trefi / 4);
    gen_stop = 1;
    drain();
    cov_ref_watch = 0;
    env.note($sformatf("longest REF gap on rank 0 under load: %0d CK, %0.2f tREFI with REF2.POSTPONE %0d",
                       cov_ref_gap_max, real'(cov_ref_gap_max) / env.cfg.trefi, env.cfg.postpone));
    if (cov_ref_gap_max > (env.cfg.postpone + 1) * env.cfg.trefi + env.cfg.trefi / 2)
      env.error($sformatf("REF gap of %0d CK, more than POSTPONE + 1 tREFI", cov_ref_gap_max));
  endtask

  `SCD_TB_TEST(cover_axi_bursts,      test_cover_axi_bursts())
  `SCD_TB_TEST(cover_refresh_pullin,  test_cover_refresh_pullin())
  `SCD_TB_TEST(cover_sr_idle,         test_cover_sr_idle())
  `SCD_TB_TEST(cover_dfi_update,      test_cover_dfi_update())
  `SCD_TB_TEST(cover_replay_limit,    test_cover_replay_limit())
  `SCD_TB_TEST(cover_sched_age,       test_cover_sched_age())
  `SCD_TB_TEST(cover_alert_drift,     test_cover_alert_drift())
  `SCD_TB_TEST(cover_alert_train,     test_cover_alert_train())
  `SCD_TB_TEST(cover_drift_urgent,    test_cover_drift_urgent())
  `SCD_TB_TEST(cover_refresh_postpone, test_cover_refresh_postpone())
