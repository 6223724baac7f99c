// ============================================================================
// scd_tb_tests_qos.svh : arbiter weight, age bound and weight apply tests
// ============================================================================

  // ==========================================================================
  // Saturating read traffic
  // ==========================================================================
  // Every port keeps the 32 reads of its AXI master outstanding and four more
  // in its queue, as in qos_shares. Each read is kept for the latency counts.
  localparam int QOS_APPLY_BURST = 8;
  localparam int QOS_WARM_UP     = 3000;

  scd_tb_txn qos_reads[$];
  longint    qos_quota_grants;
  string     qos_quota_window;

  task automatic qos_traffic(input int burst_lines);
    gen_stop = 0;
    qos_reads.delete();
    fork
      begin
        while (!gen_stop) begin
          for (int p = 0; p < 4; p++)
            while (env.rd_q[p].size() < 4) begin
              scd_tb_txn t;
              bit [39:0] a;
              a = qos_addr(p) & ~(40'(64 * burst_lines - 1));
              t = env.make_read(p, env.rnd(0, 7), a, 2 * burst_lines - 1);
              env.push(t);
              qos_reads.push_back(t);
            end
          @(posedge clk);
        end
      end
    join_none
  endtask

  // ==========================================================================
  // Shares of one window
  // ==========================================================================
  // The window and the tolerance are those of qos_shares: R beats over
  // QOS_LINES lines, and each edge of the window can hold a partial round
  // of the weights and every line of the read queue and release queue.
  // Without check_shares the shares are only printed.
  task automatic qos_window(input string name, input int weight[4], input real min_all_waiting,
                            input bit check_shares);
    longint start[4], delta[4];
    longint total, first_total;
    real share[4], expected[4], tol, worst, all_waiting;
    int weight_sum, bad;

    weight_sum = 0;
    foreach (weight[p]) weight_sum += weight[p];
    foreach (start[p]) start[p] = soak_rbeats[p];
    first_total = soak_rlines_total();
    scd_tb_arb_stats::clear();
    scd_tb_arb_stats::on = 1;
    do @(posedge clk); while (soak_rlines_total() - first_total < QOS_LINES);
    scd_tb_arb_stats::on = 0;
    foreach (delta[p]) delta[p] = (soak_rbeats[p] - start[p]) / 2;
    scd_tb_arb_stats::report(name);
    foreach (scd_tb_arb_stats::quota_grants[p])
      if (scd_tb_arb_stats::quota_grants[p] > 0 && qos_quota_grants == 0) qos_quota_window = name;
    foreach (scd_tb_arb_stats::quota_grants[p]) qos_quota_grants += scd_tb_arb_stats::quota_grants[p];
    all_waiting = 100.0 * real'(scd_tb_arb_stats::grants_all_waiting) /
                  real'((scd_tb_arb_stats::grant_clocks > 0) ? scd_tb_arb_stats::grant_clocks : 1);

    total = 0;
    foreach (delta[p]) total += delta[p];
    tol   = 100.0 * 2.0 * real'(RD_ENTRIES + 4 + weight_sum) / real'(total);
    worst = 0.0;
    bad   = -1;
    for (int p = 0; p < 4; p++) begin
      share[p]    = 100.0 * real'(delta[p]) / real'(total);
      expected[p] = 100.0 * real'(weight[p]) / real'(weight_sum);
      $display("INFO %s port %0d weight %0d: %0d lines, %0.2f percent (expected %0.2f, tolerance %0.2f)",
               name, p, weight[p], delta[p], share[p], expected[p], tol);
      if (share[p] - expected[p] > worst) worst = share[p] - expected[p];
      if (expected[p] - share[p] > worst) worst = expected[p] - share[p];
      if (bad < 0 && (share[p] < expected[p] - tol || share[p] > expected[p] + tol)) bad = p;
    end
    env.note($sformatf("%s: largest share error %0.2f points over %0d lines", name, worst, total));

    if (all_waiting < min_all_waiting)
      env.error($sformatf("%s: only %0.1f percent of the grants found all four ports waiting, the test needs %0.1f",
                          name, all_waiting, min_all_waiting));
    if (check_shares && bad >= 0)
      env.error($sformatf("%s: port %0d with weight %0d got %0.2f percent of %0d lines, expected %0.2f +- %0.2f",
                          name, bad, weight[bad], share[bad], total, expected[bad], tol));
  endtask

  // ==========================================================================
  // Read queue quota over every window
  // ==========================================================================
  task automatic qos_check_quota();
    if (qos_quota_grants > 0)
      env.error($sformatf("%0d read grants went to a port over its read queue quota while another active port was not over its own (first in %s)",
                          qos_quota_grants, qos_quota_window));
  endtask

  // ==========================================================================
  // Test: equal weights
  // ==========================================================================
  task automatic test_qos_weights_equal();
    int weight[4];
    weight = '{4, 4, 4, 4};
    env.cfg.enable_build_features();
    env.cfg.weight = weight;
    env.watchdog   = 200000;
    bring_up();
    full_backpressure_off();
    qos_traffic(1);
    wait_clocks(QOS_WARM_UP);
    qos_window("qos_weights_equal", weight, 0.0, 1);
    gen_stop = 1;
    drain();
    qos_check_quota();
  endtask

  // ==========================================================================
  // Test: latency of the weight-1 port under weights 1, 2, 4 and 8
  // ==========================================================================
  // The bound runs from the AR handshake to the first R beat and is the sum
  // of the terms below, in controller clocks. Every read is costed at
  // tFAW / 4 CK, the activate rate of one rank when each read misses its
  // page, as in qos_urgent.
  //   idle     a lone read to a closed bank, the largest of six (measured)
  //   grant    at most 31 older lines of its port, which holds 32 bursts,
  //            are served ahead of the line, and the port takes at least
  //            one line in 15 (1 of 1 + 2 + 4 + 8) at the arbiter and at
  //            the read pick, so at most 32 x 15 lines
  //   age      SCH0.AGE_CAP, then the 63 older entries that a late read can
  //            still meet, and tRC for its bank
  //   refresh  tRP + tRFC1 for every REF that can fall in the span, one per
  //            tREFI under traffic plus one already due
  //   return   16 lines ahead in the release queue and the two beats of each
  //            of the 31 older bursts of the port on R
  task automatic test_qos_weights_age();
    int weight[4];
    longint idle_lat, bound, span, lat, worst, warm_end;
    longint wait_grant, wait_age, wait_ref, wait_return;
    longint lat_sum[4], lat_max[4], lat_n[4];
    int cmd_ck, grants, others, refs, trefi_clk, worst_index;

    weight = '{1, 2, 4, 8};
    env.cfg.enable_build_features();
    env.cfg.weight = weight;
    env.watchdog   = 200000;
    bring_up();
    full_backpressure_off();

    // idle latency to the first R beat
    idle_lat = 0;
    for (int i = 0; i < 6; i++) begin
      scd_tb_txn t;
      settle(200);
      t = env.make_read(0, 1, qos_addr(0), 1);
      env.push(t);
      wait_done(t);
      if (t.t_first - t.t_issue > idle_lat) idle_lat = t.t_first - t.t_issue;
    end

    cmd_ck      = (env.cfg.tfaw + 3) / 4;
    others      = weight[1] + weight[2] + weight[3];
    grants      = env.max_open + ((env.max_open + weight[0] - 1) / weight[0]) * others;
    wait_grant  = (longint'(grants) * cmd_ck + 3) / 4;
    wait_age    = env.cfg.age_cap + ((RD_ENTRIES - 1) * cmd_ck + 3) / 4 + (env.cfg.trc + 3) / 4;
    wait_return = 16 + 2 * (env.max_open - 1);
    span        = idle_lat + wait_grant + wait_age + wait_return;
    trefi_clk   = env.cfg.trefi / 4;
    refs        = int'((span + trefi_clk - 1) / trefi_clk) + 1;
    wait_ref    = refs * ((env.cfg.trp + env.cfg.trfc1 + 3) / 4);
    bound       = span + wait_ref;
    $display("INFO qos_weights_age bound %0d clocks: idle %0d, %0d grants %0d, age %0d, %0d refreshes %0d, return %0d",
             bound, idle_lat, grants, wait_grant, wait_age, refs, wait_ref, wait_return);

    qos_traffic(1);
    wait_clocks(QOS_WARM_UP);
    warm_end = env.cycle;
    qos_window("qos_weights_age", weight, 0.0, 0);
    gen_stop = 1;
    drain();

    foreach (lat_n[p]) begin
      lat_sum[p] = 0;
      lat_max[p] = 0;
      lat_n[p]   = 0;
    end
    worst       = 0;
    worst_index = -1;
    foreach (qos_reads[i])
      if (qos_reads[i].t_issue >= warm_end) begin
        int p;
        p   = qos_reads[i].port;
        lat = qos_reads[i].t_first - qos_reads[i].t_issue;
        lat_sum[p] += lat;
        lat_n[p]++;
        if (lat > lat_max[p]) lat_max[p] = lat;
        if (p == 0 && lat > worst) begin
          worst       = lat;
          worst_index = i;
        end
      end
    for (int p = 0; p < 4; p++)
      $display("INFO qos_weights_age port %0d weight %0d: %0d reads, AR to first R beat mean %0.1f, largest %0d clocks",
               p, weight[p], lat_n[p], (lat_n[p] > 0) ? real'(lat_sum[p]) / real'(lat_n[p]) : 0.0, lat_max[p]);
    if (lat_n[0] == 0) env.error("the weight-1 port completed no read after the warm-up");
    if (worst > bound)
      env.error($sformatf("weight-1 port: %s took %0d clocks from AR to the first R beat (AR at %0d), bound %0d",
                          qos_reads[worst_index].describe(), worst, qos_reads[worst_index].t_issue, bound));
    qos_check_quota();
  endtask

  // ==========================================================================
  // Test: weights changed by an apply under traffic
  // ==========================================================================
  // The new weights go to the shadow copy of ARB0 before the first window,
  // which must still follow the active weights. The apply then waits for
  // its safe point while the ports keep their reads outstanding, and the
  // second window, after a new warm-up, must follow the new weights. Bursts
  // of 8 lines keep the arbiter saturated, as in qos_weights_burst.
  task automatic test_qos_weights_apply();
    int old_weight[4], new_weight[4];
    longint t_apply;
    old_weight = '{8, 4, 2, 1};
    new_weight = '{1, 2, 4, 8};
    env.cfg.enable_build_features();
    env.cfg.weight = old_weight;
    env.watchdog   = 300000;
    bring_up();
    full_backpressure_off();
    qos_traffic(QOS_APPLY_BURST);
    wait_clocks(QOS_WARM_UP);

    // shadow write only
    u_apb.write(`SCD_REG_ARB0, pack4(new_weight[0], new_weight[1], new_weight[2], new_weight[3]));
    expect_reg(`SCD_REG_ARB0, '1, pack4(new_weight[0], new_weight[1], new_weight[2], new_weight[3]), "ARB0 shadow copy");
    expect_reg(`SCD_REG_ARB0 + ACTIVE_OFFSET, '1, pack4(old_weight[0], old_weight[1], old_weight[2], old_weight[3]),
               "ARB0 active copy before APPLY");
    qos_window("qos_weights_apply before", old_weight, 95.0, 1);
    expect_reg(`SCD_REG_ARB0 + ACTIVE_OFFSET, '1, pack4(old_weight[0], old_weight[1], old_weight[2], old_weight[3]),
               "ARB0 active copy after the first window");

    // apply at the safe point
    clear_interrupts();
    t_apply = env.cycle;
    u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_APPLY);
    wait_apply_done(4000);
    env.note($sformatf("apply under traffic took %0d clocks from the APPLY write to APPLY_BUSY low",
                       env.cycle - t_apply));
    expect_reg(`SCD_REG_ARB0 + ACTIVE_OFFSET, '1, pack4(new_weight[0], new_weight[1], new_weight[2], new_weight[3]),
               "ARB0 active copy after APPLY");
    expect_reg(`SCD_REG_INT_STATUS, 32'h1 << `SCD_INT_APPLY_DONE, 32'h1 << `SCD_INT_APPLY_DONE,
               "APPLY_DONE after APPLY");
    env.cfg.weight = new_weight;

    wait_clocks(QOS_WARM_UP);
    qos_window("qos_weights_apply after", new_weight, 95.0, 1);
    gen_stop = 1;
    drain();
    qos_check_quota();
  endtask

  // ==========================================================================
  // Test registration
  // ==========================================================================
  `SCD_TB_TEST(qos_weights_equal, test_qos_weights_equal())
  `SCD_TB_TEST(qos_weights_age,   test_qos_weights_age())
  `SCD_TB_TEST(qos_weights_apply, test_qos_weights_apply())
