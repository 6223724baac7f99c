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
    dev_list.delete();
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
  // Software recovery
  // ==========================================================================
  // Requests open when the channel is abandoned
  scd_tb_txn dev_list[$];

  // Single-line traffic on one rank whose reads may end with SLVERR once the
  // channel is abandoned, so their data is checked here and not on arrival.
  task automatic dev_traffic(input int rank, input int lines, input int read_pct);
    for (int k = 0; k < lines; k++) begin
      scd_tb_txn t;
      bit [39:0] a;
      a = rank_line(rank, env.rnd(0, 255));
      if (env.coin(read_pct)) begin
        t = env.make_read(k % 4, 5, a, 1);
        t.check_data = 0;
      end else begin
        t = env.make_write(k % 4, 6, a, 1);
        if (!lines_free(t)) continue;
      end
      env.push(t);
      dev_list.push_back(t);
      if (k % 8 == 7) wait_clocks(env.rnd(0, 20));
    end
  endtask

  // Every request must have been taken on AXI before the channel is halted,
  // because a burst taken while it is halted ends with SLVERR.
  task automatic dev_all_taken(input int limit);
    int n;
    foreach (dev_list[i]) begin
      n = 0;
      while (dev_list[i].t_issue == 0) begin
        @(posedge clk);
        n++;
        if (n > limit) env.error($sformatf("request not taken on AXI: %s", dev_list[i].describe()));
      end
    end
  endtask

  // Each request of the list ended. A read ends either with SLVERR on every
  // beat or OKAY with data that the reference memory allows. A read that
  // ends after the DRAM reset of a restart was served after it, so its data
  // is undefined and only its response is checked.
  task automatic dev_check_ended(ref scd_tb_txn list[$], output int lost, output int good,
                                 input longint undefined_after = NEVER);
    lost = 0;
    good = 0;
    foreach (list[i]) begin
      scd_tb_txn t;
      line_t data;
      line_mask_t seen;
      bit slv, okv;
      string why;
      t = list[i];
      if (!t.done) env.error($sformatf("request never ended: %s", t.describe()));
      if (t.write) continue;
      data = '0;
      seen = '0;
      slv  = 0;
      okv  = 0;
      for (int k = 0; k <= t.len; k++) begin
        bit [39:0] a;
        a = t.beat_addr(k);
        data[256*a[5] +: 256] = t.rdata[k];
        seen[32*a[5] +: 32]   = '1;
        if (t.rresp[k] == `SCD_RESP_SLVERR) slv = 1;
        else okv = 1;
      end
      if (slv && okv) env.error($sformatf("read ended with mixed RRESP: %s", t.describe()));
      if (slv) begin
        lost++;
      end else if (undefined_after != NEVER && t.t_done > undefined_after) begin
        good++;
      end else begin
        if (!env.mem.check(t.beat_line(0), data, seen, 0, t.t_issue, t.t_done, why))
          env.error($sformatf("read ended OKAY with stale data, %s, %s", t.describe(), why));
        good++;
      end
    end
  endtask

  task automatic dev_poll_status(input int bit_index, input bit value, input int limit, input string what);
    bit [31:0] v;
    int polls;
    polls = 0;
    do begin
      wait_clocks(8);
      u_apb.read(`SCD_REG_STATUS, v);
      polls++;
      if (polls > limit) env.error($sformatf("STATUS 0x%08h: bit %0d never %0d (%s)", v, bit_index, value, what));
    end while (v[bit_index] != value);
  endtask

  // CTRL.ABANDON: the channel halts, every open request ends, and no command
  // reaches the devices until the re-initialization. A read and a write taken
  // while the channel is halted end with SLVERR.
  task automatic dev_abandon(input string what);
    bit [31:0] v;
    longint t_halt;
    int lost, good, n_cmd;
    scd_tb_txn r, w;
    u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_ABANDON);
    dev_poll_status(`SCD_STAT_HALTED, 1'b1, 100, "ABANDON");
    t_halt = dev_now();
    u_apb.read(`SCD_REG_CTRL, v);
    if (v[`SCD_CTRL_ABANDON]) env.error($sformatf("CTRL 0x%08h: ABANDON reads 1", v));
    dev_reg(DEV_REG_ERR_STATUS, v, $sformatf("ERR_STATUS in the halt (%s)", what));
    if (v[0]) env.error("ERR_STATUS bit 0: the alert recovery still runs in the halt");
    r = env.make_read(0, 9, rank_line(0, 300), 1);
    w = env.make_write(1, 9, rank_line(0, 301), 1);
    env.push(r);
    env.push(w);
    r.slverr = 1;
    w.slverr = 1;
    env.line_writes.delete(w.beat_line(0));
    drain();
    dev_check_ended(dev_list, lost, good);
    env.note($sformatf("%s: %0d requests ended, %0d reads SLVERR, %0d reads OKAY", what, dev_list.size(), lost, good));
    n_cmd = 0;
    for (int k = 0; k < env.cfg.ranks(); k++)
      n_cmd += count_cmds(k, DEV_RD, t_halt) + count_cmds(k, DEV_WR, t_halt) + count_cmds(k, DEV_ACT, t_halt) +
               count_cmds(k, DEV_REF, t_halt) + count_cmds(k, DEV_MRS, t_halt);
    if (n_cmd != 0) env.error($sformatf("%0d commands reached the devices while the channel was halted", n_cmd));
    u_apb.read(`SCD_REG_STATUS, v);
    if (!v[`SCD_STAT_HALTED]) env.error($sformatf("STATUS 0x%08h after the halt drained, HALTED expected", v));

    // Merges under way at the flush can end after the last master request
    dev_poll_status(`SCD_STAT_IDLE, 1'b1, 100, "queues empty in the halt");
  endtask

  // CTRL.INIT_START again: the devices are reset and initialized, boot
  // training follows, and the memory content is lost. A VREF step sets MR6
  // A5:A0 of every device to its own trained value, so mr6_mask then leaves
  // those bits to the caller.
  task automatic dev_reinit(input string what, input bit start = 1, input bit [17:0] mr6_mask = '1);
    bit [31:0] v;
    env.mem.clear();
    if (start) begin
      u_apb.write(`SCD_REG_INT_STATUS, 32'h1 << `SCD_INT_INIT_DONE);
      u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_INIT_START);
    end
    dev_poll_status(`SCD_STAT_HALTED, 1'b0, 200, $sformatf("INIT_START (%s)", what));
    dev_poll_status(`SCD_STAT_INIT_DONE, 1'b1, 4000, $sformatf("re-initialization (%s)", what));
    dev_poll_status(`SCD_STAT_TRAIN_DONE, 1'b1, 16000, $sformatf("training after the re-initialization (%s)", what));
    for (int r = 0; r < env.cfg.ranks(); r++)
      if (!dram.init_complete(r)) env.error($sformatf("INIT_DONE set before rank %0d saw its ZQCL", r));
    expect_int(`SCD_INT_INIT_DONE, 1'b1, "the re-initialization");
    check_device_mrs($sformatf("after the re-initialization (%s)", what), mr6_mask);
    env.note($sformatf("%s: channel re-initialized", what));
  endtask

  // The failing device or PHY comes back with the DRAM reset only.
  task automatic dev_fix_on_reset(input int kind);
    fork
      begin
        @(posedge clk iff dfi_reset_n != '1);
        case (kind)
          0: ;  // the model clears par_every in its own reset
          1: dram.errm.release_held(dev_now());
          default: u_phy.drop_all = 0;
        endcase
        env.note("the failing device returns with the DRAM reset");
      end
    join_none
  endtask

  // ==========================================================================
  // Test: a device that fails parity on every replay
  // ==========================================================================
  // Device 3 of rank 0 fails parity on the first ACT, RD or WR after each of
  // its MR5 restores until it is reset, so every replay raises the next alert
  // within CRC_WIN clocks of its rollback. After REPLAY_LIMIT the software
  // abandons the recovery and re-initializes the channel, as the interface
  // specification, section 8.4, gives.
  task automatic test_dev_replay_limit();
    int limit;
    bit [31:0] v;
    bit queued;
    longint n_par;
    limit = 3;
    queued = 0;
    need_alert_build();
    dev_setup(1);
    u_apb.write(DEV_REG_ERR_LIMIT, {16'h0, 8'd4, limit[7:0]});
    dev_fix_on_reset(0);
    fork
      begin
        fork
          dev_traffic(0, 60, 50);
          dev_traffic(1, 30, 50);
        join
        queued = 1;
      end
    join_none
    wait_clocks(40);
    n_par = dram.errm.n_par_err;
    dram.errm.par_every[0] = one_device(3);
    dram.errm.par_every_left = 1000000;
    wait_int(`SCD_INT_REPLAY_LIMIT, 4000, "device 3 of rank 0 failing parity on every replay");
    dev_reg(DEV_REG_ERR_STATUS, v, "ERR_STATUS at REPLAY_LIMIT");
    if (v[15:8] < limit)
      env.error($sformatf("REPLAY_LIMIT raised with ERR_STATUS.REPLAY_RUN %0d, ERR_LIMIT.REPLAY %0d", v[15:8], limit));
    dev_int_check(`SCD_INT_REPLAY_LIMIT, "REPLAY_LIMIT");
    expect_int(`SCD_INT_PAR_REPLAY, 1'b1, "parity replays");
    wait (queued);
    dev_all_taken(4000);
    if (dram.errm.par_every_left == 1000000) env.error("the device made no parity error");
    env.note($sformatf("%0d requests open at ABANDON", env.pending()));

    dev_abandon("REPLAY_LIMIT");
    dev_reg(DEV_REG_ERR_STATUS, v, "ERR_STATUS after ABANDON");
    if (v[15:8] != 0) env.error($sformatf("ERR_STATUS.REPLAY_RUN %0d after ABANDON", v[15:8]));
    dev_reg(DEV_REG_REPLAY_COUNT, v, "REPLAY_COUNT");
    if (v[15:0] < limit) env.error($sformatf("REPLAY_COUNT counts %0d parity replays, %0d or more expected", v[15:0], limit));
    env.note($sformatf("%0d parity errors made before the recovery", dram.errm.n_par_err - n_par));
    dev_reinit("REPLAY_LIMIT");
    if (dram.errm.par_every_left != 0) env.error("the device reset did not end its parity failures");
    dev_traffic_after(40);
    expect_int(`SCD_INT_REPLAY_LIMIT, 1'b0, "no replay after the re-initialization");
    err_report();
  endtask

  // ==========================================================================
  // Test: a device that holds ALERT_n low
  // ==========================================================================
  // Device 4 of rank 1 holds ALERT_n low under traffic on both ranks until it
  // is reset. Where alerts recover, placement stays frozen while it is low.
  // The minimal build has no recovery, so its traffic continues and only the
  // interrupts are raised. In both builds the software abandons and
  // re-initializes the channel, which resets the device.
  task automatic test_dev_alert_stuck();
    bit [31:0] v;
    bit recover;
    bit queued;
    longint t0;
    int n_cmd;
    dev_setup(1);
    recover = env.cfg.build_capar || env.cfg.build_wcrc;
    dev_fix_on_reset(1);
    queued = 0;
    fork
      begin
        fork
          dev_traffic(0, 40, 60);
          dev_traffic(1, 40, 60);
        join
        queued = 1;
      end
    join_none
    wait_clocks(40);
    dram.errm.hold_alert(dev_now() + 8, 1, 4);
    wait_int(`SCD_INT_ALERT_STUCK, 2000, "device 4 of rank 1 holding ALERT_n low");
    dev_reg(DEV_REG_ERR_STATUS, v, "ERR_STATUS while ALERT_n is held");
    if (!v[2]) env.error("ERR_STATUS bit 2 (ALERT_n low after the filter) clear while ALERT_n is held low");
    if (recover && !v[0]) env.error("ERR_STATUS bit 0 (alert recovery running) clear while ALERT_n is held low");
    u_apb.read(`SCD_REG_STATUS, v);
    if (recover && !v[`SCD_STAT_ERR_BUSY]) env.error("STATUS.ERR_BUSY clear while ALERT_n is held low");
    dev_int_check(`SCD_INT_ALERT_STUCK, "ALERT_STUCK");

    t0 = dev_now();
    wait (queued);
    dev_all_taken(4000);
    wait_clocks(1000);
    n_cmd = 0;
    for (int r = 0; r < 2; r++)
      n_cmd += count_cmds(r, DEV_RD, t0) + count_cmds(r, DEV_WR, t0) + count_cmds(r, DEV_ACT, t0);
    if (recover && n_cmd != 0) env.error($sformatf("%0d ACT, RD or WR placed while ALERT_n was held low", n_cmd));
    if (!recover && n_cmd == 0) env.error("no ACT, RD or WR placed while ALERT_n was held low in the build without recovery");
    if (recover && env.pending() == 0) env.error("every request completed while ALERT_n was held low");
    expect_int(`SCD_INT_ALERT_STUCK, 1'b0, "ALERT_STUCK is raised once per pulse");

    dev_abandon("ALERT_STUCK");
    dev_reg(DEV_REG_ERR_STATUS, v, "ERR_STATUS after ABANDON");
    if (!v[2]) env.error("ERR_STATUS bit 2 clear while the device still holds ALERT_n low");
    dev_reg(DEV_REG_STUCK_COUNT, v, "STUCK_COUNT");
    if (v[15:0] != 1) env.error($sformatf("STUCK_COUNT 0x%08h after one stuck alert", v));
    dev_reg(DEV_REG_ALERT_COUNT, v, "ALERT_COUNT");
    if (v[15:0] != 1) env.error($sformatf("ALERT_COUNT 0x%08h after one alert", v));
    expect_int(`SCD_INT_ALERT, 1'b1, "the held pulse is a filtered alert");
    dev_reinit("ALERT_STUCK");
    settle(600);
    dev_reg(DEV_REG_ERR_STATUS, v, "ERR_STATUS after the re-initialization");
    if (v[2] || v[0]) env.error($sformatf("ERR_STATUS 0x%08h after the device was reset", v));
    dev_reg(DEV_REG_REPLAY_COUNT, v, "REPLAY_COUNT");
    if (v[15:0] != 0) env.error($sformatf("REPLAY_COUNT 0x%08h, the abandoned recovery must not replay", v));
    dev_traffic_after(60);
    err_report();
  endtask

  // ==========================================================================
  // Test: a device whose every read word is dropped
  // ==========================================================================
  // Every read of the window faults until it reaches ERR_WINDOW.RD_RETRY
  // failures and ends with SLVERR. Full writes queued beside them end OKAY.
  // RD_FATAL is raised once when FAULT_RUN reaches ERR_LIMIT.RD_FATAL, and
  // not again within the run after it is cleared. The words stay lost until
  // the device is reset, so the software re-initializes the channel while a
  // second batch of reads is still retrying.
  task automatic test_dev_rd_fatal();
    bit [31:0] v;
    bit [39:0] lines[$], wlines[$];
    scd_tb_txn rds[$], wrs[$];
    longint words;
    int lost, good;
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
    dev_fix_on_reset(2);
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

    // A second batch is still retrying when the software starts the
    // re-initialization, which halts the channel first.
    foreach (lines[i]) begin
      scd_tb_txn t;
      t = env.make_read(i % 4, 4 + i % 4, lines[i], 1);
      t.check_data = 0;
      env.push(t);
      dev_list.push_back(t);
    end
    dev_all_taken(4000);
    wait_clocks(200);
    if (env.pending() == 0) env.error("the second batch of reads ended before the re-initialization");
    u_apb.write(`SCD_REG_INT_STATUS, 32'h1 << `SCD_INT_INIT_DONE);
    u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_INIT_START);
    drain();
    dev_check_ended(dev_list, lost, good);
    if (good != 0) env.error($sformatf("%0d reads ended OKAY while every read word was dropped", good));
    env.note($sformatf("RD_FATAL: %0d reads ended with SLVERR in the halt of INIT_START", lost));
    dev_reinit("RD_FATAL", 0);
    if (u_phy.drop_all) env.error("the device reset did not end the dropped words");
    rds.delete();
    write_lines(lines);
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
