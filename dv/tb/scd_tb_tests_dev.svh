// ============================================================================
// scd_tb_tests_dev.svh : device failure and interrupt tests
// ============================================================================

  localparam bit [11:0] DEV_REG_ERR_LIMIT    = 12'h20C;
  localparam bit [11:0] DEV_REG_ERR_STATUS   = 12'h214;
  localparam bit [11:0] DEV_REG_ALERT_COUNT  = 12'h218;
  localparam bit [11:0] DEV_REG_REPLAY_COUNT = 12'h21C;
  localparam bit [11:0] DEV_REG_RD_COUNT     = 12'h220;
  localparam bit [11:0] DEV_REG_STUCK_COUNT  = 12'h224;
  localparam bit [11:0] DEV_REG_RD_LOG       = 12'h234;

  // ==========================================================================
  // Common steps
  // ==========================================================================
  task automatic dev_setup(input bit two_rank);
    err_config(two_rank, 0);
    bring_up();
    u_apb.write(`SCD_REG_INT_ENABLE, 32'h0);
    u_apb.write(`SCD_REG_INT_STATUS, 32'hFFFF_FFFF);
    wait_clocks(2);
  endtask

  // The source is pending with every enable clear. irq must follow its
  // enable, and a write of 1 must clear the source alone.
  task automatic dev_int_check(input int source, input string what);
    bit [31:0] v, w;
    read_int(v);
    if (!v[source]) env.error($sformatf("%s: INT_STATUS 0x%08h, bit %0d clear", what, v, source));
    if (irq) env.error($sformatf("%s: irq high with INT_ENABLE 0", what));
    u_apb.write(`SCD_REG_INT_ENABLE, 32'h1 << source);
    wait_clocks(2);
    if (!irq) env.error($sformatf("%s: irq low with INT_STATUS bit %0d set and enabled", what, source));
    u_apb.write(`SCD_REG_INT_ENABLE, 32'h0);
    wait_clocks(2);
    if (irq) env.error($sformatf("%s: irq high after INT_ENABLE bit %0d was cleared", what, source));
    u_apb.write(`SCD_REG_INT_ENABLE, 32'h1 << source);
    wait_clocks(2);
    if (!irq) env.error($sformatf("%s: irq low after INT_ENABLE bit %0d was set again", what, source));
    read_int(v);
    u_apb.write(`SCD_REG_INT_STATUS, 32'h1 << source);
    wait_clocks(2);
    read_int(w);
    if (w[source]) env.error($sformatf("%s: INT_STATUS bit %0d still set after writing 1 to it", what, source));
    if ((v & ~w) != (32'h1 << source))
      env.error($sformatf("%s: clearing bit %0d changed INT_STATUS from 0x%08h to 0x%08h", what, source, v, w));
    if (irq) env.error($sformatf("%s: irq still high after INT_STATUS bit %0d was cleared", what, source));
    u_apb.write(`SCD_REG_INT_ENABLE, 32'h0);
    env.note($sformatf("%s: INT_STATUS bit %0d raised, masked, enabled and cleared", what, source));
  endtask

  task automatic dev_reg(input bit [11:0] addr, output bit [31:0] v, input string name);
    u_apb.read(addr, v);
    env.note($sformatf("%s 0x%08h", name, v));
  endtask

  // Fresh traffic after the recovery, on both ranks when two are enabled
  task automatic dev_traffic_after(input int base);
    scd_tb_txn rds[$];
    bit [39:0] lines[$];
    for (int r = 0; r < env.cfg.ranks(); r++)
      for (int k = 0; k < 8; k++) lines.push_back(rank_line(r, base + k));
    write_lines(lines);
    push_reads(lines, rds);
    drain();
    foreach (rds[i])
      if (rds[i].rresp.size() == 0 || rds[i].rresp[0] != `SCD_RESP_OKAY)
        env.error($sformatf("read after the recovery did not end OKAY: %s", rds[i].describe()));
  endtask

  // ==========================================================================
  // Test: a device that fails parity on every replay
  // ==========================================================================
  // Device 3 of rank 0 fails parity on the first ACT, RD or WR after each of
  // its MR5 restores, so every replay raises the next alert within CRC_WIN
  // clocks of its rollback. After ERR_LIMIT.REPLAY consecutive replays the
  // device fails twice more, and the interrupt must not be raised again
  // within the run. No request is lost in a replay.
  task automatic test_dev_replay_limit();
    int limit, fails;
    bit [31:0] v;
    longint n_par;
    limit = 3;
    fails = limit + 2;
    need_alert_build();
    dev_setup(1);
    u_apb.write(DEV_REG_ERR_LIMIT, {16'h0, 8'd4, limit[7:0]});
    fork
      rank_traffic(0, 1200, 50);
      rank_traffic(1, 300, 50);
    join_none
    wait_clocks(300);
    n_par = dram.errm.n_par_err;
    dram.errm.par_every[0] = one_device(3);
    dram.errm.par_every_left = fails;
    wait_int(`SCD_INT_REPLAY_LIMIT, 4000, "device 3 of rank 0 failing parity on every replay");
    dev_reg(DEV_REG_ERR_STATUS, v, "ERR_STATUS at REPLAY_LIMIT");
    if (v[15:8] < limit)
      env.error($sformatf("REPLAY_LIMIT raised with ERR_STATUS.REPLAY_RUN %0d, ERR_LIMIT.REPLAY %0d", v[15:8], limit));
    dev_int_check(`SCD_INT_REPLAY_LIMIT, "REPLAY_LIMIT");
    while (dram.errm.par_every_left > 0) @(posedge clk);
    do begin
      wait_clocks(16);
      u_apb.read(DEV_REG_ERR_STATUS, v);
    end while (v[0]);
    dev_reg(DEV_REG_ERR_STATUS, v, "ERR_STATUS after the last replay");
    if (v[15:8] < fails)
      env.error($sformatf("ERR_STATUS.REPLAY_RUN %0d after %0d consecutive parity replays", v[15:8], fails));
    drain();
    settle(600);
    if (dram.errm.n_par_err - n_par != fails)
      env.error($sformatf("%0d parity errors made, %0d planned", dram.errm.n_par_err - n_par, fails));
    dev_reg(DEV_REG_REPLAY_COUNT, v, "REPLAY_COUNT");
    if (v[15:0] < fails) env.error($sformatf("REPLAY_COUNT counts %0d parity replays, %0d expected", v[15:0], fails));
    expect_int(`SCD_INT_REPLAY_LIMIT, 1'b0, "REPLAY_LIMIT is raised once per run of consecutive replays");
    expect_int(`SCD_INT_PAR_REPLAY, 1'b1, "parity replays");
    check_device_mrs("after the replays");

    // The register map gives no software step for this case, so traffic is
    // checked to resume by itself once the device passes.
    dev_traffic_after(40);
    err_report();
  endtask

  // ==========================================================================
  // Test: a device that holds ALERT_n low
  // ==========================================================================
  // Device 4 of rank 1 holds ALERT_n low under traffic on both ranks. Where
  // alerts recover, placement stays frozen until it lets go and the parity
  // recovery then completes every request. The minimal build has no
  // recovery, so its traffic continues and only the interrupts are raised.
  task automatic test_dev_alert_stuck();
    bit [31:0] v;
    bit recover;
    longint t0;
    int n_cmd;
    dev_setup(1);
    recover = env.cfg.build_capar || env.cfg.build_wcrc;
    fork
      rank_traffic(0, 400, 60);
      rank_traffic(1, 400, 60);
    join_none
    wait_clocks(300);
    dram.errm.hold_alert(dev_now() + 8, 1, 4);
    wait_int(`SCD_INT_ALERT_STUCK, 2000, "device 4 of rank 1 holding ALERT_n low");
    dev_reg(DEV_REG_ERR_STATUS, v, "ERR_STATUS while ALERT_n is held");
    if (!v[2]) env.error("ERR_STATUS bit 2 (ALERT_n low after the filter) clear while ALERT_n is held low");
    if (recover && !v[0]) env.error("ERR_STATUS bit 0 (alert recovery running) clear while ALERT_n is held low");
    u_apb.read(`SCD_REG_STATUS, v);
    if (recover && !v[`SCD_STAT_ERR_BUSY]) env.error("STATUS.ERR_BUSY clear while ALERT_n is held low");
    dev_int_check(`SCD_INT_ALERT_STUCK, "ALERT_STUCK");

    t0 = dev_now();
    fork
      rank_traffic(0, 100, 50);
    join_none
    wait_clocks(1000);
    n_cmd = 0;
    for (int r = 0; r < 2; r++)
      n_cmd += count_cmds(r, DEV_RD, t0) + count_cmds(r, DEV_WR, t0) + count_cmds(r, DEV_ACT, t0);
    if (recover && n_cmd != 0) env.error($sformatf("%0d ACT, RD or WR placed while ALERT_n was held low", n_cmd));
    if (!recover && n_cmd == 0) env.error("no ACT, RD or WR placed while ALERT_n was held low in the build without recovery");
    expect_int(`SCD_INT_ALERT_STUCK, 1'b0, "ALERT_STUCK is raised once per pulse");

    dram.errm.release_held(dev_now() + 8);
    drain();
    settle(600);
    dev_reg(DEV_REG_ERR_STATUS, v, "ERR_STATUS after the release");
    if (v[2] || v[0]) env.error($sformatf("ERR_STATUS 0x%08h after ALERT_n was released", v));
    dev_reg(DEV_REG_STUCK_COUNT, v, "STUCK_COUNT");
    if (v[15:0] != 1) env.error($sformatf("STUCK_COUNT 0x%08h after one stuck alert", v));
    dev_reg(DEV_REG_ALERT_COUNT, v, "ALERT_COUNT");
    if (v[15:0] != 1) env.error($sformatf("ALERT_COUNT 0x%08h after one alert", v));
    expect_int(`SCD_INT_ALERT, 1'b1, "the held pulse is a filtered alert");
    if (env.cfg.build_capar) begin
      dev_reg(DEV_REG_REPLAY_COUNT, v, "REPLAY_COUNT");
      if (v[15:0] != 1) env.error($sformatf("REPLAY_COUNT 0x%08h, one parity replay expected after the release", v));
      expect_int(`SCD_INT_PAR_REPLAY, 1'b1, "the parity recovery after the release");
    end
    check_device_mrs("after the stuck alert");

    // The recovery starts when ALERT_n returns high, and the register map
    // gives no software step while it stays low.
    dev_traffic_after(60);
    err_report();
  endtask

  // ==========================================================================
  // Test: a PHY that drops every read word
  // ==========================================================================
  // Every read of the window faults until it reaches ERR_WINDOW.RD_RETRY
  // failures and ends with SLVERR. Full writes queued beside them end OKAY.
  // RD_FATAL is raised once when FAULT_RUN reaches ERR_LIMIT.RD_FATAL, and
  // not again within the run after it is cleared.
  task automatic test_dev_rd_fatal();
    bit [31:0] v;
    bit [39:0] lines[$], wlines[$];
    scd_tb_txn rds[$], wrs[$];
    longint words;
    dev_setup(1);
    env.stall_limit = 40000;
    for (int r = 0; r < 2; r++)
      for (int k = 0; k < 8; k++) begin
        lines.push_back(rank_line(r, k));
        wlines.push_back(rank_line(r, 20 + k));
      end
    write_lines(lines);
    words = u_phy.n_rank_drops;
    u_phy.drop_all = 1;
    push_reads(lines, rds);
    foreach (rds[i]) rds[i].slverr = 1;
    foreach (wlines[i]) begin
      scd_tb_txn t;
      t = env.make_write(i % 4, 7, wlines[i], 1);
      env.push(t);
      wrs.push_back(t);
    end
    wait_int(`SCD_INT_RD_FATAL, 4000, "every read word dropped");
    dev_reg(DEV_REG_ERR_STATUS, v, "ERR_STATUS at RD_FATAL");
    if (v[23:16] < 4)
      env.error($sformatf("RD_FATAL raised with ERR_STATUS.FAULT_RUN %0d, ERR_LIMIT.RD_FATAL 4", v[23:16]));
    dev_int_check(`SCD_INT_RD_FATAL, "RD_FATAL");
    drain();
    u_phy.drop_all = 0;
    if (u_phy.n_rank_drops == words) env.error("no read word was dropped");
    expect_int(`SCD_INT_RD_FATAL, 1'b0, "RD_FATAL is raised once per run of recoveries");
    expect_int(`SCD_INT_RD_TIMING, 1'b1, "read faults");
    settle(300);
    dev_reg(DEV_REG_RD_COUNT, v, "RD_COUNT");
    if (v[31:16] != lines.size())
      env.error($sformatf("RD_COUNT 0x%08h counts %0d failed reads, %0d reads failed", v, v[31:16], lines.size()));
    if (v[15:0] < 3 * lines.size())
      env.error($sformatf("RD_COUNT 0x%08h counts %0d read recoveries, at least %0d expected (RD_RETRY 3)",
                          v, v[15:0], 3 * lines.size()));
    dev_reg(`SCD_REG_RD_ERR_CNT, v, "RD_ERR_CNT");
    if (v < 3 * lines.size()) env.error($sformatf("RD_ERR_CNT %0d below the %0d recoveries", v, 3 * lines.size()));
    dev_reg(DEV_REG_RD_LOG, v, "RD_LOG");
    if (!v[31]) env.error("RD_LOG holds no valid entry after the read faults");

    // The register map gives no software step, so reads are checked to pass
    // again once the PHY returns its words.
    rds.delete();
    push_reads(lines, rds);
    drain();
    foreach (rds[i])
      if (rds[i].rresp[0] != `SCD_RESP_OKAY) env.error($sformatf("read after the recovery: %s", rds[i].describe()));
    dev_traffic_after(80);
    dev_reg(DEV_REG_ERR_STATUS, v, "ERR_STATUS at the end");
    if (v[23:16] != 0) env.error($sformatf("ERR_STATUS.FAULT_RUN %0d after reads that passed", v[23:16]));
  endtask

  `SCD_TB_TEST(dev_replay_limit, test_dev_replay_limit())
  `SCD_TB_TEST(dev_alert_stuck,  test_dev_alert_stuck())
  `SCD_TB_TEST(dev_rd_fatal,     test_dev_rd_fatal())
