// ============================================================================
// scd_tb_tests_sched.svh : late requests of one contended bank
// ============================================================================

  localparam int SCHED_BG     = 2;
  localparam int SCHED_BA     = 1;
  localparam int SCHED_ROW_A  = 'h70;
  localparam int SCHED_ROW_B  = 'h71;
  localparam int SCHED_ROW_C  = 'h72;
  localparam int SCHED_COLS   = 64;
  localparam int SCHED_ROUNDS = 6;

  // Every request of the test, its row and the DRAM CK of its column
  // command, and the REFs of rank 0 and the activates of the bank
  scd_tb_txn sched_reqs[$];
  int        sched_row[$];
  longint    sched_col_ck[$];
  longint    sched_ref_ck[$];
  longint    sched_act_ck[int][$];

  // SCH0.AGE_CAP in force from each clock on
  longint    sched_cap_from[$];
  int        sched_cap[$];

  // Queue inserts seen in the design, and the insert clock and active
  // SCH0.AGE_CAP of each request
  typedef struct {
    longint     clock;
    bit         write;
    int         port;
    line_addr_t line;
    int         cap;
  } sched_insert_t;

  sched_insert_t sched_inserts[$];
  bit            sched_watching;
  longint        sched_ins[$];
  int            sched_ins_cap[$];

  // ==========================================================================
  // Common steps
  // ==========================================================================
  function automatic bit [39:0] sched_addr(int row, int col);
    return loc_addr(0, SCHED_BG, SCHED_BA, row, col % SCHED_COLS);
  endfunction

  function automatic longint sched_key(bit write, int bg, int ba, int row, int col_line);
    return (longint'(write) << 40) | (longint'(bg) << 36) | (longint'(ba) << 32) | (longint'(row) << 8) |
           longint'(col_line);
  endfunction

  function automatic longint sched_ck(longint clock);
    return 4 * clock + env.cfg.cmd_lat;
  endfunction

  function automatic longint sched_clock(longint ck);
    return (ck - env.cfg.cmd_lat) / 4;
  endfunction

  function automatic int sched_ceil4(int ck);
    return (ck + 3) / 4;
  endfunction

  // The rows of the test are written in full first, so that every read is
  // checked against the reference memory
  task automatic sched_fill(input int rows[$]);
    foreach (rows[r])
      for (int col = 0; col < SCHED_COLS; col++) begin
        scd_tb_txn t;
        t = env.make_write(col % 4, 2, sched_addr(rows[r], col), 1);
        env.push(t);
      end
    settle(100);
  endtask

  // A raised cap is taken from the register write and a lowered one from
  // the end of its apply, so that the age bound holds the larger cap over
  // the apply.
  task automatic sched_set_cap(input int cap);
    longint written;
    written = env.cycle;
    if (sched_cap.size() != 0) rules_age_cap(cap);
    sched_cap_from.push_back((sched_cap.size() != 0 && cap > sched_cap[$]) ? written : env.cycle);
    sched_cap.push_back(cap);
  endtask

  function automatic int sched_cap_max(longint from, longint to);
    int cap;
    cap = 0;
    foreach (sched_cap[i])
      if (sched_cap_from[i] <= to && (i + 1 == sched_cap.size() || sched_cap_from[i + 1] > from))
        if (sched_cap[i] > cap) cap = sched_cap[i];
    return cap;
  endfunction

  // ==========================================================================
  // Queue inserts
  // ==========================================================================
  // Age order and lateness count from the insert, which follows the grant of
  // the arbiter and not the AR or AW handshake. An apply stops the grants,
  // so lines accepted around it are granted in round-robin turns, far from
  // their acceptance order. The active cap is read in the insert clock.
  // The queues are empty when an apply loads, so every entry keeps that cap.
  task automatic sched_watch_inserts();
    if (sched_watching) return;
    sched_watching = 1;
    fork
      forever begin
        @(posedge clk);
        if (u_dut.info_wr_en) begin
          sched_insert_t s;
          s.clock = env.cycle;
          s.write = u_dut.info_wr_write;
          s.port  = int'(u_dut.info_wr_port);
          s.line  = u_dut.info_wr_addr;
          s.cap   = int'(u_dut.cfg_sched[`SCD_SCH_AGE_CAP]);
          sched_inserts.push_back(s);
        end
      end
    join_none
  endtask

  function automatic longint sched_port_key(bit write, int port, line_addr_t line);
    return (longint'(write) << 40) | (longint'(port) << 36) | longint'(line);
  endfunction

  // Each insert goes to the oldest request of its port, direction and line
  // that was accepted by then and has no insert yet
  function automatic void sched_match_inserts();
    int waiting[longint][$];
    int missing;
    sched_ins.delete();
    sched_ins_cap.delete();
    foreach (sched_reqs[i]) begin
      longint key;
      sched_ins.push_back(NEVER);
      sched_ins_cap.push_back(0);
      key = sched_port_key(sched_reqs[i].write, sched_reqs[i].port, sched_reqs[i].addr[39:6]);
      waiting[key].push_back(i);
    end

    foreach (sched_inserts[n]) begin
      sched_insert_t s;
      longint key;
      s   = sched_inserts[n];
      key = sched_port_key(s.write, s.port, s.line);
      if (!waiting.exists(key)) continue;
      foreach (waiting[key][k]) begin
        int i;
        i = waiting[key][k];
        if (sched_reqs[i].t_issue <= s.clock) begin
          sched_ins[i]     = s.clock;
          sched_ins_cap[i] = s.cap;
          waiting[key].delete(k);
          break;
        end
      end
    end

    missing = 0;
    foreach (sched_reqs[i])
      if (sched_ins[i] == NEVER) begin
        if (missing == 0)
          env.error($sformatf("no queue insert seen for %s accepted at clock %0d", sched_reqs[i].describe(),
                              sched_reqs[i].t_issue));
        missing++;
      end
    if (missing > 1) env.error($sformatf("%0d requests without a queue insert", missing));
  endfunction

  // ==========================================================================
  // Column commands from the device log
  // ==========================================================================
  // The open row of each bank of rank 0 is followed through the log, and a
  // RD or WR is matched to the oldest request of its line that had been
  // inserted and not yet placed.
  function automatic void sched_match();
    int idx_of[longint][$];
    int open_row[4][4];
    sched_match_inserts();
    foreach (open_row[g, b]) open_row[g][b] = -1;
    sched_col_ck.delete();
    sched_row.delete();
    sched_ref_ck.delete();
    sched_act_ck.delete();
    foreach (sched_reqs[i]) begin
      dram_loc_t loc;
      longint key;
      int pos;
      sched_col_ck.push_back(NEVER);
      loc = map_line(env.cfg, sched_reqs[i].addr[39:6]);
      sched_row.push_back(loc.row);
      key = sched_key(sched_reqs[i].write, loc.bg, loc.ba, loc.row, loc.col >> 3);
      pos = idx_of[key].size();
      while (pos > 0 && sched_ins[idx_of[key][pos - 1]] > sched_ins[i]) pos--;
      idx_of[key].insert(pos, i);
    end

    foreach (dram.log[n]) begin
      cmd_rec_t c;
      c = dram.log[n];
      if (c.rank != 0) continue;
      case (c.cmd)
        DEV_REF:  sched_ref_ck.push_back(c.t);
        DEV_ACT: begin
          open_row[c.bg][c.ba] = c.row;
          if (c.bg == SCHED_BG && c.ba == SCHED_BA) sched_act_ck[c.row].push_back(c.t);
        end
        DEV_PRE:  open_row[c.bg][c.ba] = -1;
        DEV_PREA: foreach (open_row[g, b]) open_row[g][b] = -1;
        DEV_RD, DEV_WR: begin
          longint key;
          key = sched_key(c.cmd == DEV_WR, c.bg, c.ba, open_row[c.bg][c.ba], c.col >> 3);
          if (idx_of.exists(key))
            foreach (idx_of[key][k]) begin
              int i;
              i = idx_of[key][k];
              if (sched_ck(sched_ins[i]) < c.t) begin
                sched_col_ck[i] = c.t;
                idx_of[key].delete(k);
                break;
              end
            end
          if (c.ap) open_row[c.bg][c.ba] = -1;
        end
        default: ;
      endcase
    end
  endfunction

  function automatic int sched_refs(longint from_ck, longint to_ck);
    int n;
    n = 0;
    foreach (sched_ref_ck[i]) if (sched_ref_ck[i] > from_ck && sched_ref_ck[i] < to_ck) n++;
    return n;
  endfunction

  function automatic int sched_acts(int row, longint from_ck, longint to_ck);
    int n;
    n = 0;
    if (sched_act_ck.exists(row))
      foreach (sched_act_ck[row][i]) if (sched_act_ck[row][i] > from_ck && sched_act_ck[row][i] < to_ck) n++;
    return n;
  endfunction

  function automatic longint sched_first_ref(longint from_ck, longint to_ck);
    foreach (sched_ref_ck[i]) if (sched_ref_ck[i] > from_ck && sched_ref_ck[i] < to_ck) return sched_ref_ck[i];
    return NEVER;
  endfunction

  // ==========================================================================
  // Age bound
  // ==========================================================================
  // The bound of the verification plan, section 6.2.2, is AGE_CAP + E(FAIR
  // + RETURN) from insert. At the top level E is the request itself and
  // every older request still waiting when it was accepted, FAIR is one
  // activate cycle of the bank up to the column command (tRC + tRCD), and
  // RETURN is RDLAT. Clocks held by refresh are not counted, so each REF in
  // the wait adds tRAS + tRP + tRFC.
  function automatic void sched_age_check(string what);
    int fair, ret, ref_hold, worst_slack;
    int delta[];
    fair     = sched_ceil4(env.cfg.trc + env.cfg.trcd);
    ret      = sched_ceil4(env.cfg.rdlat());
    ref_hold = sched_ceil4(env.cfg.tras + env.cfg.trp + env.cfg.trfc1);
    worst_slack = 1 << 30;
    foreach (sched_reqs[i])
      if (sched_col_ck[i] == NEVER) begin
        env.error($sformatf("%s: no column command found for %s accepted at clock %0d", what,
                            sched_reqs[i].describe(), sched_reqs[i].t_issue));
        return;
      end

    // requests accepted before each clock and not yet placed in it
    delta = new[env.cycle + 2];
    foreach (delta[k]) delta[k] = 0;
    foreach (sched_reqs[j]) begin
      delta[sched_reqs[j].t_issue + 1]++;
      delta[sched_clock(sched_col_ck[j]) + 1]--;
    end
    for (int k = 1; k < delta.size(); k++) delta[k] += delta[k - 1];

    foreach (sched_reqs[i]) begin
      scd_tb_txn t;
      longint wait_clocks_seen, bound;
      int older, refs;
      t     = sched_reqs[i];
      older = delta[t.t_issue];
      refs  = sched_refs(sched_ck(t.t_issue), sched_col_ck[i]);
      bound = sched_cap_max(t.t_issue, sched_clock(sched_col_ck[i])) + (older + 1) * (fair + ret) + refs * ref_hold;
      wait_clocks_seen = sched_clock(sched_col_ck[i]) - t.t_issue;
      if (bound - wait_clocks_seen < worst_slack) worst_slack = bound - wait_clocks_seen;
      if (wait_clocks_seen > bound)
        env.error($sformatf("%s: %s accepted at clock %0d waited %0d clocks for its column command (DRAM CK %0d), age bound %0d (%0d older requests waiting, %0d REF)",
                            what, t.describe(), t.t_issue, wait_clocks_seen, sched_col_ck[i], bound, older, refs));
    end
    env.note($sformatf("%s: %0d requests within the age bound, least margin %0d clocks", what, sched_reqs.size(),
                       worst_slack));
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Each streaming port keeps six single-line requests open to its row, in
  // columns of its own, so that no line is open twice
  task automatic sched_stream(input bit write, input int rows[4]);
    int count[4];
    foreach (count[p]) count[p] = 0;
    while (!gen_stop) begin
      for (int p = 1; p < 4; p++) begin
        if (rows[p] < 0) continue;
        if (write) begin
          if (env.wr_q[p].size() + env.wr_open[p] < 6) begin
            scd_tb_txn t;
            t = env.make_write(p, p, sched_addr(rows[p], 16 * p + count[p] % 16), 1);
            if (lines_free(t)) begin
              env.push(t);
              sched_reqs.push_back(t);
            end
            count[p]++;
          end
        end else if (env.rd_q[p].size() + env.rd_open[p] < 6) begin
          scd_tb_txn t;
          t = env.make_read(p, p, sched_addr(rows[p], 16 * p + count[p] % 16), 1);
          env.push(t);
          sched_reqs.push_back(t);
          count[p]++;
        end
      end
      @(posedge clk);
    end
  endtask

  // Waits until a random lead of clocks before the next REF of rank 0 is
  // due. REF2.POSTPONE and PULLIN must be 0, so that the REFs come every
  // tREFI under traffic, and the first REF must have been seen.
  task automatic sched_before_ref(input int lead_min, input int lead_max);
    longint due_ck;
    due_ck = dfi_ref_ck[0][$] + env.cfg.trefi;
    while (due_ck < 4 * (env.cycle + 200)) due_ck += env.cfg.trefi;
    wait_clocks(int'(due_ck / 4 - env.rnd(lead_min, lead_max) - env.cycle));
  endtask

  task automatic sched_first_ref_seen();
    while (dfi_ref_ck[0].size() == 0) begin
      @(posedge clk);
      if (env.cycle > 4 * env.cfg.trefi) env.error("no REF of rank 0 at the DFI within four tREFI");
    end
  endtask

  // ==========================================================================
  // Test: a late row miss of a bank closed by refresh
  // ==========================================================================
  // REF2.POSTPONE and PULLIN are 0, so that the REFs of rank 0 come every
  // tREFI under traffic and each miss can be sent just before one, timed
  // from the last REF seen at the DFI. The rank hold of the REF lasts longer
  // than AGE_CAP, so once it ends the miss and the requests of row A that
  // are older than it are all late.
  task automatic sched_closed_bank(input bit write);
    int rows[4];
    int fill_rows[$];
    scd_tb_txn misses[$];
    int hits, bad;
    string first_bad;

    env.cfg.enable_build_features();
    env.cfg.age_cap  = 128;
    env.cfg.postpone = 0;
    env.cfg.pullin   = 0;
    dram.log_en = 1;
    bring_up();
    sched_reqs.delete();
    sched_cap_from.delete();
    sched_cap.delete();
    sched_set_cap(env.cfg.age_cap);
    sched_watch_inserts();
    fill_rows = '{SCHED_ROW_A, SCHED_ROW_B};
    sched_fill(fill_rows);

    rows = '{-1, SCHED_ROW_A, SCHED_ROW_A, SCHED_ROW_A};
    gen_stop = 0;
    fork
      sched_stream(write, rows);
    join_none

    sched_first_ref_seen();
    for (int round = 0; round < SCHED_ROUNDS; round++) begin
      scd_tb_txn m;
      sched_before_ref(4, 24);
      if (write) begin
        m = env.make_write(0, 1, sched_addr(SCHED_ROW_B, round), 1);
        while (!lines_free(m)) @(posedge clk);
      end else begin
        m = env.make_read(0, 1, sched_addr(SCHED_ROW_B, round), 1);
      end
      env.push(m);
      sched_reqs.push_back(m);
      misses.push_back(m);
      wait_done(m);
      wait_clocks(env.rnd(40, 200));
    end
    gen_stop = 1;
    drain();
    settle(100);

    sched_match();
    sched_age_check(write ? "writes" : "reads");
    hits = 0;
    bad  = 0;
    first_bad = "";
    foreach (misses[k]) begin
      longint ar_ck, ref_ck, miss_ck;
      int older, acts, refs;
      int index;
      index = -1;
      foreach (sched_reqs[i]) if (sched_reqs[i] == misses[k]) index = i;
      ar_ck   = sched_ck(misses[k].t_issue);
      miss_ck = sched_col_ck[index];
      ref_ck  = sched_first_ref(ar_ck, miss_ck);
      if (ref_ck == NEVER) begin
        env.note($sformatf("round %0d: no REF between the miss (AR at clock %0d) and its column command", k,
                           misses[k].t_issue));
        continue;
      end
      older = 0;
      foreach (sched_reqs[i])
        if (i != index && sched_ins[i] < sched_ins[index] && sched_col_ck[i] > ref_ck) older++;
      acts = sched_acts(SCHED_ROW_A, ref_ck, miss_ck);
      refs = sched_refs(ref_ck, miss_ck);
      env.note($sformatf("round %0d: miss AR at clock %0d, inserted at clock %0d, REF at CK %0d with %0d older requests of row A waiting, row A opened %0d times before the miss at CK %0d (wait %0d clocks)",
                         k, misses[k].t_issue, sched_ins[index], ref_ck, older, acts, miss_ck,
                         sched_clock(miss_ck) - misses[k].t_issue));
      if (older == 0) continue;
      hits++;

      // The late requests inserted before the miss all hit row A and go
      // first in age order, so one activate serves them, and only a further
      // REF may close the row again before the miss.
      if (acts > 1 + refs) begin
        bad++;
        if (first_bad == "")
          first_bad = $sformatf("row 0x%0h of BG%0d BA%0d opened %0d times between the REF at CK %0d and the column command of the late miss to row 0x%0h at CK %0d (AR at clock %0d, inserted at clock %0d, %0d older requests of row A waiting at the REF, %0d REF after it, SCH0.AGE_CAP %0d)",
                                SCHED_ROW_A, SCHED_BG, SCHED_BA, acts, ref_ck, SCHED_ROW_B, miss_ck,
                                misses[k].t_issue, sched_ins[index], older, refs, sched_ins_cap[index]);
      end
    end
    if (hits == 0)
      env.error($sformatf("no REF fell while a late miss and older requests of row A waited in %0d rounds",
                          SCHED_ROUNDS));
    if (bad != 0) env.error($sformatf("%s, in %0d of %0d rounds", first_bad, bad, hits));
  endtask

  // ==========================================================================
  // Test: late misses of one bank with SCH0.AGE_CAP lowered under traffic
  // ==========================================================================
  // Ports 1 and 2 stream reads to row A, port 3 to row B and port 0 sends
  // one read at a time to row C. With a high cap, row A keeps its hits and
  // the reads of rows B and C wait. Lowering the cap then turns most of
  // them late in the same clock, so their misses reserve the bank back to
  // back. The test ends within eight tREFI, so refresh is only postponed.
  localparam int SCHED_CAP_HIGH = 1024;
  localparam int SCHED_CAP_LOW  = 32;

  task automatic sched_miss_reads();
    int k;
    k = 0;
    while (!gen_stop) begin
      scd_tb_txn m;
      m = env.make_read(0, 1, sched_addr(SCHED_ROW_C, k), 1);
      env.push(m);
      sched_reqs.push_back(m);
      wait_done(m);
      k++;
    end
  endtask

  // The first request of a row placed after the first activate of that row
  // from a given CK
  function automatic string sched_served_after(int row, longint from_ck);
    longint act_ck;
    int first;
    act_ck = NEVER;
    if (sched_act_ck.exists(row))
      foreach (sched_act_ck[row][k])
        if (sched_act_ck[row][k] > from_ck) begin
          act_ck = sched_act_ck[row][k];
          break;
        end
    first = -1;
    foreach (sched_reqs[j])
      if (sched_row[j] == row && sched_col_ck[j] > act_ck && (first < 0 || sched_col_ck[j] < sched_col_ck[first]))
        first = j;
    if (first < 0) return $sformatf("ACT at CK %0d served no request", act_ck);
    return $sformatf("the ACT at CK %0d served %s, inserted at clock %0d, at CK %0d", act_ck,
                     sched_reqs[first].describe(), sched_ins[first], sched_col_ck[first]);
  endfunction

  // Once a read is late, the requests of its bank served ahead of it are
  // the older ones in age order, so a row other than its own is opened at
  // most once for each run of that row among the older reads still waiting,
  // and once more for each REF. A read is late AGE_CAP clocks after the
  // clock that follows its insert, and is judged two clocks later.
  function automatic void sched_run_check(string what);
    int checked, bad, worst;
    string first_bad;
    checked   = 0;
    bad       = 0;
    worst     = -100;
    first_bad = "";
    foreach (sched_reqs[i]) begin
      scd_tb_txn r;
      longint late, from_ck, to_ck;
      int rows_seen[$];
      longint ages[$];
      int row_list[3];
      r = sched_reqs[i];
      if (r.write) continue;
      late    = sched_ins[i] + 1 + sched_ins_cap[i];
      from_ck = sched_ck(late + 2);
      to_ck   = sched_col_ck[i];
      if (to_ck <= from_ck) continue;
      checked++;

      // older reads of the bank still waiting, in insert order
      foreach (sched_reqs[j]) begin
        int pos;
        if (j == i || sched_reqs[j].write || sched_ins[j] >= sched_ins[i] || sched_col_ck[j] <= from_ck) continue;
        pos = ages.size();
        while (pos > 0 && ages[pos - 1] > sched_ins[j]) pos--;
        ages.insert(pos, sched_ins[j]);
        rows_seen.insert(pos, sched_row[j]);
      end
      ages.push_back(sched_ins[i]);
      rows_seen.push_back(sched_row[i]);

      row_list = '{SCHED_ROW_A, SCHED_ROW_B, SCHED_ROW_C};
      foreach (row_list[x]) begin
        int runs, acts, refs;
        if (row_list[x] == sched_row[i]) continue;
        runs = 0;
        foreach (rows_seen[k])
          if (rows_seen[k] == row_list[x] && (k == 0 || rows_seen[k - 1] != row_list[x])) runs++;
        acts = sched_acts(row_list[x], from_ck, to_ck);
        refs = sched_refs(from_ck, to_ck);
        if (acts - runs - refs > worst) worst = acts - runs - refs;
        if (acts > runs + refs) begin
          bad++;
          if (first_bad == "")
            first_bad = $sformatf("%s: read of row 0x%0h (%s, AR at clock %0d, inserted at clock %0d) late from clock %0d with SCH0.AGE_CAP %0d, row 0x%0h opened %0d times from CK %0d to CK %0d (its column command), %0d runs of that row among the %0d older reads still waiting, %0d REF; %s",
                                  what, sched_row[i], r.describe(), r.t_issue, sched_ins[i], late, sched_ins_cap[i],
                                  row_list[x], acts, from_ck, to_ck, runs, rows_seen.size() - 1, refs,
                                  sched_served_after(row_list[x], from_ck));
        end
      end
    end
    env.note($sformatf("%s: %0d late reads checked for reopened rows, at most %0d activates over the runs and REFs",
                       what, checked, worst));
    if (checked == 0) env.error($sformatf("%s: no read turned late", what));
    if (bad != 0) env.error($sformatf("%s, and %0d more", first_bad, bad - 1));
  endfunction

  task automatic test_late_miss_back_to_back();
    int rows[4];
    int fill_rows[$];

    env.cfg.enable_build_features();
    env.cfg.age_cap = SCHED_CAP_HIGH;
    dram.log_en = 1;
    bring_up();
    sched_reqs.delete();
    sched_cap_from.delete();
    sched_cap.delete();
    sched_set_cap(env.cfg.age_cap);
    sched_watch_inserts();
    fill_rows = '{SCHED_ROW_A, SCHED_ROW_B, SCHED_ROW_C};
    sched_fill(fill_rows);

    rows = '{-1, SCHED_ROW_A, SCHED_ROW_A, SCHED_ROW_B};
    gen_stop = 0;
    fork
      sched_stream(0, rows);
      sched_miss_reads();
    join_none

    for (int round = 0; round < SCHED_ROUNDS; round++) begin
      wait_clocks(env.rnd(300, 900));
      sched_set_cap(SCHED_CAP_LOW);
      wait_clocks(env.rnd(200, 500));
      sched_set_cap(SCHED_CAP_HIGH);
    end
    gen_stop = 1;
    drain();
    settle(100);

    sched_match();
    sched_age_check("reads");
    sched_run_check("reads");
  endtask

  task automatic test_late_miss_closed_bank();
    sched_closed_bank(0);
  endtask

  task automatic test_late_hit_write();
    env.cfg.wr_hi = 16;
    env.cfg.wr_lo = 4;
    sched_closed_bank(1);
  endtask

  // ==========================================================================
  // Registration
  // ==========================================================================
  `SCD_TB_TEST(late_miss_closed_bank,  test_late_miss_closed_bank())
  `SCD_TB_TEST(late_miss_back_to_back, test_late_miss_back_to_back())
  `SCD_TB_TEST(late_hit_write,         test_late_hit_write())
