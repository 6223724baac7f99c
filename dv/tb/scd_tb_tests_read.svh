// ============================================================================
// scd_tb_tests_read.svh : read return fault regressions
// ============================================================================

  localparam bit [11:0] READ_REG_ERR_WINDOW = 12'h208;

  // ==========================================================================
  // Common steps
  // ==========================================================================
  task automatic read_set_par_win(input int par_win);
    u_apb.write(READ_REG_ERR_WINDOW, {12'h0, 4'd3, 8'd21, 8'(par_win)});
  endtask

  task automatic read_expect_faults(input longint low, input longint high, input string what);
    bit [31:0] v;
    u_apb.read(`SCD_REG_RD_ERR_CNT, v);
    if (v < low || v > high)
      env.error($sformatf("RD_ERR_CNT %0d, expected %0d to %0d (%s)", v, low, high, what));
  endtask

  // Moves the burst of the only read in flight s CK later at the device and
  // drives one extra word in the CK before it. Called before the PHY has
  // taken the burst's first word.
  task automatic read_shift_burst(input int s, input int limit);
    longint first;
    bit [80:0] beats[8];
    int n;
    n = 0;
    while (dram.rd_dq.size() == 0) begin
      @(negedge clk);
      n++;
      if (n > limit) begin
        env.error("no read burst reached the device model");
        return;
      end
    end
    void'(dram.rd_dq.first(first));
    if (first[0]) env.error($sformatf("burst starts on odd beat %0d", first));
    for (int i = 0; i < 8; i++) begin
      if (!dram.rd_dq.exists(first + i)) env.error($sformatf("beat %0d of the burst is missing", i));
      beats[i] = dram.rd_dq[first + i];
      dram.rd_dq.delete(first + i);
    end
    for (int i = 0; i < 8; i += 2)
      if (dram.errm.rd_rank.exists(first + i)) dram.errm.rd_rank.delete(first + i);
    for (int i = 0; i < 8; i++) dram.rd_dq[first + 2 * s + i] = beats[i];
    dram.rd_dq[first + 2 * s - 2] = {9'h1FF, 72'hC3_A55A_C33C_A55A_C33C};
    dram.rd_dq[first + 2 * s - 1] = {9'h1FF, 72'h3C_5AA5_3CC3_5AA5_3CC3};
  endtask

  // ==========================================================================
  // Test: streaming reads at the longest parity window
  // ==========================================================================
  // Every line waits PAR_WIN + 1 clocks from its RD, which at PAR_WIN 15 is
  // longer than the read return time by more lines than the old four-line
  // release queue held.
  task automatic test_rd_release_window();
    real pct;
    longint next[4];
    longint rd0, pushed;
    bit [31:0] v;
    env.cfg.enable_build_features();
    env.watchdog = 120000;
    bring_up();
    u_apb.write(`SCD_REG_INT_ENABLE, 32'hFFFF_FFFF);
    read_set_par_win(15);
    full_backpressure_off();
    foreach (next[p]) next[p] = p * MB;
    rd0    = dram.n_rd;
    pushed = 0;
    gen_stop = 0;
    fork
      begin
        while (!gen_stop) begin
          for (int p = 0; p < 4; p++)
            while (env.rd_q[p].size() < 8) begin
              scd_tb_txn t;
              t = env.make_read(p, p, next[p], 1);
              next[p] += 64;
              env.push(t);
              pushed++;
            end
          @(posedge clk);
        end
      end
    join_none
    wait_clocks(2000);
    measure_bus(8000, pct);
    gen_stop = 1;
    drain();
    settle(300);
    $display("INFO rd_release_window bus busy %0.1f percent over 8000 clocks at PAR_WIN 15, %0d reads", pct, pushed);
    read_expect_faults(0, 0, "streaming reads at PAR_WIN 15");
    expect_int(`SCD_INT_RD_TIMING, 1'b0, "streaming reads at PAR_WIN 15");
    if (dram.n_rd - rd0 != pushed)
      env.error($sformatf("%0d RD at the device for %0d read lines, so reads were issued again", dram.n_rd - rd0,
                          pushed));
    if (pct < 80.0) env.error($sformatf("read stream kept the data bus %0.1f percent busy", pct));
  endtask

  // ==========================================================================
  // Test: extra word directly before a late burst
  // ==========================================================================
  // RD_TOL 2 opens a start window of nine CK. For every CK of the window an
  // extra word is driven there and the burst follows it, so the line taken
  // is shifted by one word. The parity window is shorter than the read
  // return time, so a completed line would be released at once. The shifted
  // line must be dropped and the read issued again with its data intact.
  task automatic test_rd_stray_before_late();
    bit [39:0] lines[$];
    bit [31:0] v, count0;
    int positions;
    err_config(0, 0);
    env.cfg.rd_tol = 2;
    env.watchdog   = 200000;
    bring_up();
    u_apb.write(`SCD_REG_INT_ENABLE, 32'hFFFF_FFFF);
    read_set_par_win(2);
    positions = 4 * env.cfg.rd_tol + 1;
    for (int k = 0; k < 2 * positions; k++) lines.push_back(rank_line(0, 300 + k));
    write_lines(lines);
    settle(300);
    for (int pass = 0; pass < 2; pass++)
      for (int j = 0; j < positions; j++) begin
        scd_tb_txn t;
        u_apb.read(`SCD_REG_RD_ERR_CNT, count0);
        read_line(j % 4, lines[pass * positions + j], t);
        read_shift_burst(j + 1, 400);
        wait_done(t);
        settle(300);
        u_apb.read(`SCD_REG_RD_ERR_CNT, v);
        env.note($sformatf("extra word %0d CK into the start window, pass %0d: %0d read faults", j, pass, v - count0));
        if (v == count0) env.error($sformatf("no read fault for the extra word %0d CK into the start window", j));
      end
    expect_int(`SCD_INT_RD_TIMING, 1'b1, "shifted bursts");
    run_random(20, 50, 3, 0, 0, 0);
    drain();
  endtask

  // ==========================================================================
  // Test: refresh postponed under traffic that never stops
  // ==========================================================================
  // Read and write queues that never empty keep rank 0 busy. Every owed REF
  // is postponed up to REF2.POSTPONE, scaled by the fine-granularity mode,
  // and then placed as urgent, so the longest REF gap on rank 0 is close to
  // POSTPONE + 1 intervals. REF2.PULLIN 1 lets the idle rank run one REF
  // ahead before the traffic starts. The DDR4 model checks the JESD79-4
  // limits on postponed REFs and on the REF interval.
  longint read_ref_last_ck;
  longint read_ref_gap_max;
  bit     read_ref_watch;

  always @(posedge clk) begin
    if (read_ref_watch && rst_n)
      for (int p = 0; p < 4; p++)
        if (!dfi_cs_n[p*RANKS] && dfi_cke[p*RANKS] && dfi_act_n[p] && !dfi_ras_n[p] && !dfi_cas_n[p] && dfi_we_n[p]) begin
          if (read_ref_last_ck >= 0 && 4 * env.cycle + p - read_ref_last_ck > read_ref_gap_max)
            read_ref_gap_max = 4 * env.cycle + p - read_ref_last_ck;
          read_ref_last_ck = 4 * env.cycle + p;
        end
  end

  task automatic test_refresh_postpone_traffic(input int fgr);
    longint refi;
    int limit;
    env.cfg.enable_build_features();
    env.cfg.fgr     = fgr;
    env.cfg.pullin  = 1;
    env.cfg.postpone = 8;
    env.watchdog    = 400000;
    refi  = env.cfg.trefi >> fgr;
    limit = env.cfg.postpone << fgr;
    bring_up();
    full_backpressure_off();
    read_ref_last_ck = -1;
    read_ref_gap_max = 0;
    read_ref_watch   = 1;
    gen_stop = 0;
    fork
      begin
        while (!gen_stop) begin
          for (int p = 0; p < 4; p++)
            while (env.rd_q[p].size() + env.wr_q[p].size() < 16) begin
              scd_tb_txn t;
              bit [39:0] a;
              a = {6'h0, 28'($urandom), 6'h0} & ((40'h1 << (6 + env.cfg.map_pos[`SCD_MAP_FIELD_RANK])) - 1);
              if (env.coin(67)) t = env.make_read(p, env.rnd(0, 7), a, 1);
              else begin
                t = env.make_write(p, env.rnd(0, 7), a, 1);
                if (!lines_free(t)) continue;
              end
              env.push(t);
            end
          @(posedge clk);
        end
      end
    join_none
    wait_clocks(int'((limit + 6) * refi / 4));
    gen_stop = 1;
    drain();
    read_ref_watch = 0;
    $display("INFO refresh_postpone_traffic FGR %0d: longest REF gap on rank 0 under load %0d CK, %0.2f intervals of %0d CK, limit %0d postponed",
             fgr, read_ref_gap_max, real'(read_ref_gap_max) / refi, refi, limit);
    if (read_ref_gap_max < (limit - 1) * refi)
      env.error($sformatf("longest REF gap %0d CK, so fewer than %0d of %0d REFs were postponed under traffic",
                          read_ref_gap_max, limit - 1, limit));
    if (read_ref_gap_max > (limit + 1) * refi)
      env.error($sformatf("REF gap of %0d CK, more than %0d intervals", read_ref_gap_max, limit + 1));
  endtask

  // ==========================================================================
  // Test registration
  // ==========================================================================
  `SCD_TB_TEST(rd_release_window,   test_rd_release_window())
  `SCD_TB_TEST(rd_stray_before_late, test_rd_stray_before_late())
  `SCD_TB_TEST(refresh_postpone_1x, test_refresh_postpone_traffic(0))
  `SCD_TB_TEST(refresh_postpone_4x, test_refresh_postpone_traffic(2))
