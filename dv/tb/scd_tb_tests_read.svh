// ============================================================================
// scd_tb_tests_read.svh : read return fault regressions
// ============================================================================

  localparam bit [11:0] READ_REG_ERR_WINDOW = 12'h208;
  localparam bit [11:0] READ_REG_RD_LOG     = 12'h234;

  // ==========================================================================
  // Common steps
  // ==========================================================================
  task automatic read_set_par_win(input int par_win);
    u_apb.write(READ_REG_ERR_WINDOW, {12'h0, 4'd3, 8'd21, 8'(par_win)});
  endtask

  // Applies column spacings, the rank switch gap and RD_TOL while the
  // controller is idle. Bring-up programs RD_TOL 1 whatever the test set.
  task automatic read_set_spacing(input int tccd_s, input int tccd_l, input int r2r_rank, input int rd_tol);
    bit [31:0] v;
    env.cfg.tccd_s    = tccd_s;
    env.cfg.tccd_l    = tccd_l;
    env.cfg.tr2r_rank = r2r_rank;
    env.cfg.rd_tol    = rd_tol;
    u_apb.write(`SCD_REG_TIM1, pack4(env.cfg.trtp, env.cfg.twr, env.cfg.tccd_s, env.cfg.tccd_l));
    u_apb.write(`SCD_REG_TIM10, pack4(env.cfg.tmrd, env.cfg.trtw, env.cfg.tr2r_rank, env.cfg.tw2w_rank));
    u_apb.write(`SCD_REG_DFI1, pack4(env.cfg.rdlat(), env.cfg.rdlat(), env.cfg.rd_tol, 0));
    u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_APPLY);
    do u_apb.read(`SCD_REG_STATUS, v); while (v[`SCD_STAT_APPLY_BUSY]);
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
    env.watchdog = 200000;
    bring_up();
    read_set_spacing(4, 8, 6, 2);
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

  // Moves the bursts of the two reads in flight so that a stray word sits
  // directly before the first, the first burst's fourth word falls on the
  // first CK of the second read, and the second burst comes one CK late.
  // Called before the PHY has taken the first burst's first word.
  task automatic read_shift_chain(input int limit, output int gap);
    longint first[2];
    bit [80:0] beats[2][8];
    int shift[2];
    int n;
    n   = 0;
    gap = 0;
    while (dram.rd_dq.size() < 16) begin
      @(negedge clk);
      n++;
      if (n > limit) begin
        env.error("the two read bursts did not reach the device model together");
        return;
      end
    end
    void'(dram.rd_dq.first(first[0]));
    first[1] = first[0] + 7;
    void'(dram.rd_dq.next(first[1]));
    gap = (first[1] - first[0]) / 2;
    if (first[0][0] || first[1][0]) env.error($sformatf("bursts start on odd beats %0d and %0d", first[0], first[1]));
    if (gap < 4 || gap - 3 > 4 * env.cfg.rd_tol) begin
      env.error($sformatf("reads %0d CK apart, outside the 4 to %0d CK the chain needs", gap, 4 * env.cfg.rd_tol + 3));
      return;
    end
    shift[0] = gap - 3;
    shift[1] = 1;
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 8; i++) begin
        if (!dram.rd_dq.exists(first[b] + i)) env.error($sformatf("beat %0d of burst %0d is missing", i, b));
        beats[b][i] = dram.rd_dq[first[b] + i];
        dram.rd_dq.delete(first[b] + i);
      end
      for (int i = 0; i < 8; i += 2)
        if (dram.errm.rd_rank.exists(first[b] + i)) dram.errm.rd_rank.delete(first[b] + i);
    end
    for (int b = 0; b < 2; b++)
      for (int i = 0; i < 8; i++) dram.rd_dq[first[b] + 2 * shift[b] + i] = beats[b][i];
    dram.rd_dq[first[0] + 2 * shift[0] - 2] = {9'h1FF, 72'hC3_A55A_C33C_A55A_C33C};
    dram.rd_dq[first[0] + 2 * shift[0] - 1] = {9'h1FF, 72'h3C_5AA5_3CC3_5AA5_3CC3};
  endtask

  // ==========================================================================
  // Test: stray word before two late bursts in a row
  // ==========================================================================
  // Both lines of each pair are taken one word early, and only the word
  // after the second burst is out of place. PAR_WIN 2 is shorter than the
  // read return time, so the first line of the pair is due for release
  // before that word arrives. Neither line may be delivered shifted, and
  // both must come back intact after the read return recovery.
  task automatic test_rd_shift_chain();
    bit [39:0] lines[$];
    bit [31:0] v, count0;
    err_config(0, 0);
    env.watchdog = 200000;
    bring_up();
    read_set_spacing(4, 8, 6, 3);
    u_apb.write(`SCD_REG_INT_ENABLE, 32'hFFFF_FFFF);
    read_set_par_win(2);
    for (int k = 0; k < 8; k++) lines.push_back(rank_line(0, 300 + k));
    write_lines(lines);
    settle(300);
    for (int pair = 0; pair < 4; pair++) begin
      scd_tb_txn leading, trailing;
      int gap;
      u_apb.read(`SCD_REG_RD_ERR_CNT, count0);
      read_line(0, lines[2 * pair], leading);
      read_line(1, lines[2 * pair + 1], trailing);
      read_shift_chain(400, gap);
      wait_done(leading);
      wait_done(trailing);
      settle(300);
      u_apb.read(`SCD_REG_RD_ERR_CNT, v);
      env.note($sformatf("pair %0d, reads %0d CK apart: %0d read faults", pair, gap, v - count0));
      if (v == count0) env.error($sformatf("no read fault for the shifted pair %0d", pair));
    end
    expect_int(`SCD_INT_RD_TIMING, 1'b1, "shifted pairs");
    run_random(20, 50, 3, 0, 0, 0);
    drain();
  endtask

  // ==========================================================================
  // Read commands at the DFI
  // ==========================================================================
  longint read_dfi_ck[$];
  int     read_dfi_rank[$];
  bit     read_dfi_watch;

  always @(posedge clk) begin
    if (read_dfi_watch && rst_n)
      for (int p = 0; p < 4; p++)
        for (int r = 0; r < RANKS; r++)
          if (!dfi_cs_n[p*RANKS + r] && dfi_act_n[p] && dfi_ras_n[p] && !dfi_cas_n[p] && dfi_we_n[p]) begin
            read_dfi_ck.push_back(4 * env.cycle + p);
            read_dfi_rank.push_back(r);
          end
  end

  task automatic read_dfi_start();
    read_dfi_ck.delete();
    read_dfi_rank.delete();
    read_dfi_watch = 1;
  endtask

  function automatic string read_dfi_gaps(int first, int count);
    string s;
    s = "";
    for (int i = first + 1; i < first + count && i < read_dfi_ck.size(); i++)
      s = {s, $sformatf("%s%0d", (s == "") ? "" : " ", read_dfi_ck[i] - read_dfi_ck[i-1])};
    return s;
  endfunction

  // Moves the bursts of the n reads in flight into a shifted run: a stray
  // word directly before the first burst, the first burst moved so that its
  // fourth word falls on the first CK of the second read, and every later
  // burst one CK late. The run needs the first two reads 4 to 4 RD_TOL + 4
  // CK apart and the later ones back to back, otherwise nothing is moved.
  // Only a run whose first two reads are want CK apart is moved. Called
  // before the PHY has taken the first burst's first word.
  task automatic read_shift_bursts(input int n, input int limit, input int want, output int gaps[$],
                                   output bit shifted);
    longint first[$];
    bit [80:0] beats[$];
    int shift;
    int count;
    longint b;
    count   = 0;
    shifted = 0;
    gaps.delete();
    while (dram.rd_dq.size() < 8 * n) begin
      @(negedge clk);
      count++;
      if (count > limit) begin
        env.note($sformatf("%0d read bursts did not reach the device model together", n));
        return;
      end
    end
    void'(dram.rd_dq.first(b));
    first.push_back(b);
    for (int i = 1; i < n; i++) begin
      b = first[i-1] + 7;
      void'(dram.rd_dq.next(b));
      first.push_back(b);
      gaps.push_back(int'(first[i] - first[i-1]) / 2);
    end
    foreach (first[i]) if (first[i][0]) env.error($sformatf("burst %0d starts on odd beat %0d", i, first[i]));
    if (gaps[0] != want || want > 4 * env.cfg.rd_tol + 4) return;
    for (int i = 1; i < n - 1; i++) if (gaps[i] != 4) return;
    foreach (first[i])
      for (int j = 0; j < 8; j++) begin
        if (!dram.rd_dq.exists(first[i] + j)) env.error($sformatf("beat %0d of burst %0d is missing", j, i));
        beats.push_back(dram.rd_dq[first[i] + j]);
        dram.rd_dq.delete(first[i] + j);
        if (j % 2 == 0 && dram.errm.rd_rank.exists(first[i] + j)) dram.errm.rd_rank.delete(first[i] + j);
      end
    foreach (first[i]) begin
      shift = (i == 0) ? gaps[0] - 3 : 1;
      for (int j = 0; j < 8; j++) dram.rd_dq[first[i] + 2 * shift + j] = beats[8 * i + j];
    end
    dram.rd_dq[first[0] + 2 * (gaps[0] - 3) - 2] = {9'h1FF, 72'hC3_A55A_C33C_A55A_C33C};
    dram.rd_dq[first[0] + 2 * (gaps[0] - 3) - 1] = {9'h1FF, 72'h3C_5AA5_3CC3_5AA5_3CC3};
    shifted = 1;
  endtask

  // ==========================================================================
  // Tests: shifted runs at every position of the start window
  // ==========================================================================
  // RD_TOL 3 opens a start window of 13 CK, and position k puts the stray
  // word k CK into the first read's window, so the first two reads must be
  // k + 4 CK apart. The rows are opened by a read of another column just
  // before, so every timed read is a page hit. At position 0 the reads lie
  // in bank groups 0 to n - 1 of rank 0 and go back to back at tCCD_S 4 CK.
  // At the other positions the first read is on rank 1 and the others in
  // bank groups 0 and 1 of rank 0, so the rank switch spaces the first two
  // and tCCD_S 4 CK the last two. A rank switch is placed 4 CK plus
  // R2R_RANK after the previous read, so R2R_RANK is set to k. Read ODT is
  // off, because the ODT pin of a rank that reads 5 CK after the other rank
  // would not fall in time. PAR_WIN 2 is shorter than the read return time.
  // No shifted line may be delivered, and every line must come back intact
  // after the read return recovery.
  task automatic test_rd_shift_positions(input int n, input int low, input int high);
    bit [39:0] lines[$];
    bit [39:0] opens[$];
    bit [31:0] v, count0;
    bit covered[int];
    bit two_rank;
    int rd_tol;
    rd_tol   = 3;
    two_rank = high > 0;
    err_config(two_rank, 0);
    env.watchdog = 900000;
    bring_up();
    if (two_rank) begin
      env.cfg.odt_rd_map[0] = 0;
      env.cfg.odt_rd_map[1] = 0;
      u_apb.write(`SCD_REG_ODT0, env.cfg.odt0_word());
    end
    u_apb.write(`SCD_REG_INT_ENABLE, 32'hFFFF_FFFF);
    read_set_par_win(2);
    full_backpressure_off();
    for (int attempt = 0; attempt < 60 && covered.size() < high - low + 1; attempt++) begin
      scd_tb_txn t[$];
      int gaps[$];
      int open[$];
      int want, spacing, row;
      bit shifted, switch_rank;
      string dfi;
      for (int pos = low; pos <= high; pos++) if (!covered.exists(pos)) open.push_back(pos);
      want        = open[attempt % open.size()] + 4;
      switch_rank = want > 4;
      spacing     = switch_rank ? want - 4 : 4;
      if (spacing < 1) spacing = 1;
      read_set_spacing(4, 8, switch_rank ? spacing : 6, rd_tol);

      // timed lines and the lines that open their rows
      row = 40 + attempt;
      lines.delete();
      opens.delete();
      for (int i = 0; i < n; i++) begin
        int rank, group;
        rank  = (switch_rank && i == 0) ? 1 : 0;
        group = switch_rank ? ((i == 2) ? 1 : 0) : i;
        lines.push_back(loc_addr(rank, group, 1, row, 0));
        opens.push_back(loc_addr(rank, group, 1, row, 1));
      end
      write_lines(lines);
      settle(100);
      foreach (opens[i]) begin
        scd_tb_txn r;
        read_line(i, opens[i], r);
        t.push_back(r);
      end
      foreach (t[i]) wait_done(t[i]);
      t.delete();

      // timed reads, the rank switch read first
      u_apb.read(`SCD_REG_RD_ERR_CNT, count0);
      read_dfi_start();
      foreach (lines[i]) begin
        scd_tb_txn r;
        read_line(i, lines[i], r);
        t.push_back(r);
        if (i == 0 && switch_rank) @(posedge clk);
      end
      read_shift_bursts(n, 400, want, gaps, shifted);
      foreach (t[i]) wait_done(t[i]);
      settle(300);
      read_dfi_watch = 0;
      dfi = read_dfi_gaps(0, n);
      u_apb.read(`SCD_REG_RD_ERR_CNT, v);
      env.note($sformatf("attempt %0d for position %0d, %s %0d: reads %p CK apart at the device, %s at the DFI, %s: %0d read faults",
                         attempt, want - 4, switch_rank ? "R2R_RANK" : "tCCD_S", spacing, gaps, dfi,
                         shifted ? "shifted" : "not moved", v - count0));
      if (shifted) begin
        if (read_dfi_ck.size() < n || read_dfi_ck[1] - read_dfi_ck[0] != want ||
            (n == 3 && read_dfi_ck[2] - read_dfi_ck[1] != 4))
          env.error($sformatf("position %0d: the first %0d reads at the DFI were %s CK apart, but %0d and 4 at the device",
                              want - 4, n, dfi, want));
        covered[want - 4] = 1;
        if (v == count0) env.error($sformatf("no read fault for the run shifted at position %0d", want - 4));
      end else if (v != count0) begin
        env.error($sformatf("%0d read faults for reads that were not moved (position %0d)", v - count0, want - 4));
      end
    end
    for (int pos = low; pos <= high; pos++)
      if (!covered.exists(pos))
        env.error($sformatf("no run of %0d reads reached the DFI %0d CK apart for position %0d", n, pos + 4, pos));
    expect_int(`SCD_INT_RD_TIMING, 1'b1, "shifted runs");
    read_set_spacing(4, 8, 6, 1);
    run_random(20, 50, 3, two_rank, 0, 0);
    drain();
  endtask

  // ==========================================================================
  // Test: shifted run longer than the run bound
  // ==========================================================================
  // Sixteen lines of one row in each of four bank groups of rank 0, one
  // bank group a port, are read while a PHY update holds the command bus,
  // after a read of each row has opened it. PAGE_TO is raised so that the
  // rows stay open through the hold. When the update ends every read is a
  // page hit in the queue, so the reads go out tCCD_S apart and only the
  // run bound breaks the stream. The PHY drives a stray word on the first
  // CK of the first read and returns every burst of the run one CK late,
  // so each line of the run is taken one word early and only the CK after
  // the run holds the misplaced word. No line of the run may be delivered,
  // the fault must be LATE or SPURIOUS, and every read must come back
  // intact with OKAY after the read return recovery.
  task automatic test_rd_shift_long_run();
    localparam int LINES = 16;
    bit [39:0] lines[$];
    scd_tb_txn t[$];
    bit [31:0] v, count0, log;
    longint rd0;
    int run, slverr, waited;
    err_config(0, 0);
    env.cfg.page_to = 4000;
    env.watchdog    = 200000;
    bring_up();
    u_apb.write(`SCD_REG_INT_ENABLE, 32'hFFFF_FFFF);
    read_set_par_win(2);
    full_backpressure_off();
    for (int k = 0; k < LINES; k++) lines.push_back(loc_addr(0, k % 4, 1, 60, k / 4));
    write_lines(lines);
    settle(300);

    // open the four rows
    for (int g = 0; g < 4; g++) begin
      scd_tb_txn r;
      read_line(g, loc_addr(0, g, 1, 60, 8), r);
      t.push_back(r);
    end
    foreach (t[k]) wait_done(t[k]);
    t.delete();

    // queue the reads behind a PHY update
    u_apb.read(`SCD_REG_RD_ERR_CNT, count0);
    rd0 = dram.n_rd;
    u_phy.dfi_phyupd_type = 2'd0;
    u_phy.dfi_phyupd_req  = 1'b1;
    waited = 0;
    while (!dfi_phyupd_ack && waited < 4 * env.cfg.pupd_resp) begin
      @(posedge clk);
      waited++;
    end
    if (!dfi_phyupd_ack) env.error("no dfi_phyupd_ack for the PHY update that holds the reads");
    read_dfi_start();
    u_phy.shift_run_armed = 1;
    foreach (lines[k]) begin
      scd_tb_txn r;
      read_line(k % 4, lines[k], r);
      t.push_back(r);
    end
    waited = 0;
    foreach (t[k]) while (t[k].t_issue == 0 && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    wait_clocks(16);
    u_phy.dfi_phyupd_req = 1'b0;
    foreach (t[k]) wait_done(t[k]);
    settle(300);
    read_dfi_watch = 0;

    // first run at the DFI
    run = 1;
    while (run < read_dfi_ck.size() && read_dfi_ck[run] - read_dfi_ck[run-1] == 4) run++;
    u_apb.read(`SCD_REG_RD_ERR_CNT, v);
    u_apb.read(READ_REG_RD_LOG, log);
    slverr = 0;
    foreach (t[k]) foreach (t[k].rresp[j]) if (t[k].rresp[j] != `SCD_RESP_OKAY) slverr++;
    $display("INFO rd_shift_run: %0d reads back to back at the DFI, then %s CK apart; %0d words shifted by the PHY from clock %0d; %0d RD at the device for %0d lines; %0d read faults, RD_LOG 0x%08h (code %0d); %0d beats not OKAY",
             run, read_dfi_gaps(run - 1, 4), u_phy.shift_run_words, u_phy.shift_run_cycle, dram.n_rd - rd0, LINES,
             v - count0, log, log[1:0], slverr);

    // stimulus
    if (u_phy.shift_run_armed) env.error("the PHY shifted no burst");
    if (run < 12 || (run == 12 && read_dfi_ck.size() > 12 && read_dfi_ck[12] - read_dfi_ck[11] != 5))
      env.error($sformatf("only %0d reads back to back at the DFI, then %s CK apart, so the run bound was not reached",
                          run, read_dfi_gaps(run - 1, 2)));

    // expected results
    if (v == count0) env.error("no read fault for the shifted run");
    if (!log[31] || (log[1:0] != 2'd1 && log[1:0] != 2'd2))
      env.error($sformatf("RD_LOG 0x%08h, expected a valid LATE (1) or SPURIOUS (2) entry", log));
    if (dram.n_rd - rd0 <= LINES) env.error("no read of the run was issued again");
    if (slverr != 0) env.error($sformatf("%0d beats of the run came back with SLVERR", slverr));
    expect_int(`SCD_INT_RD_TIMING, 1'b1, "shifted run");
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
  `SCD_TB_TEST(rd_shift_chain,      test_rd_shift_chain())
  `SCD_TB_TEST(rd_shift_chain_window, test_rd_shift_positions(2, 0, 12))
  `SCD_TB_TEST(rd_shift_chain_three, test_rd_shift_positions(3, 1, 12))
  `SCD_TB_TEST(rd_shift_three_nominal, test_rd_shift_positions(3, 0, 0))
  `SCD_TB_TEST(rd_shift_run,        test_rd_shift_long_run())
  `SCD_TB_TEST(refresh_postpone_1x, test_refresh_postpone_traffic(0))
  `SCD_TB_TEST(refresh_postpone_4x, test_refresh_postpone_traffic(2))
