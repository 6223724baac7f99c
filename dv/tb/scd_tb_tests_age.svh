// ============================================================================
// scd_tb_tests_age.svh : late entries of one queue among the other's misses
// ============================================================================

  localparam int AGE_ROUNDS  = 6;
  localparam int AGE_WAITING = 8;
  localparam int AGE_LIMIT   = 20000;

  // Kinds of the tested request
  localparam int AGE_FULL    = 0;
  localparam int AGE_PARTIAL = 1;
  localparam int AGE_READ    = 2;

  // Tested bank of the phase and the tested requests of the test
  int        age_bg;
  int        age_ba;
  scd_tb_txn age_tested[$];

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic bit [39:0] age_other_bank();
    int bg, ba;
    do begin
      bg = env.rnd(0, 3);
      ba = env.rnd(0, 3);
    end while (bg == age_bg && ba == age_ba);
    return loc_addr(0, bg, ba, env.rnd(0, 65535), env.rnd(0, 127));
  endfunction

  // Ports 1 to 3 keep eight single-line requests waiting behind their open
  // ones, each to a random row of a bank other than the tested one, so that
  // the queue always holds misses whose banks can be activated. Writes are
  // half lines, so that each is a read-modify-write.
  task automatic age_stream(input bit write);
    while (!gen_stop) begin
      for (int p = 1; p < 4; p++) begin
        scd_tb_txn t;
        if (write) begin
          if (env.wr_q[p].size() >= AGE_WAITING) continue;
          t = env.make_write(p, p, age_other_bank() + 32 * env.rnd(0, 1), 0);
          if (!lines_free(t)) continue;
        end else begin
          if (env.rd_q[p].size() >= AGE_WAITING) continue;
          t = env.make_read(p, p, age_other_bank(), 1);
        end
        env.push(t);
        sched_reqs.push_back(t);
      end
      @(posedge clk);
    end
  endtask

  // A write is served once its WR reaches the tested bank, a read once its
  // data is back
  task automatic age_wait_served(input scd_tb_txn t, inout int pos);
    bit served;
    served = 0;
    while (!served) begin
      @(posedge clk);
      if (t.write)
        for (; pos < dram.log.size(); pos++) begin
          cmd_rec_t c;
          c = dram.log[pos];
          if (c.rank == 0 && c.cmd == DEV_WR && c.bg == age_bg && c.ba == age_ba && t.t_issue != 0 &&
              c.t > sched_ck(t.t_issue))
            served = 1;
        end
      else
        served = t.done;
      if (t.t_issue != 0 && env.cycle - t.t_issue > AGE_LIMIT)
        env.error($sformatf("%s (accepted at clock %0d) not served by BG%0d BA%0d after %0d clocks", t.describe(),
                            t.t_issue, age_bg, age_ba, AGE_LIMIT));
    end
  endtask

  // Port 0 sends one request at a time to a random row of the tested bank,
  // the next once the last has been served
  task automatic age_phase(input int cap, input int kind);
    string kinds[3];
    int pos;
    kinds  = '{"full-line writes", "32-byte writes", "reads"};
    age_bg = env.rnd(0, 3);
    age_ba = env.rnd(0, 3);
    if (cap != env.cfg.age_cap) sched_set_cap(cap);
    env.note($sformatf("SCH0.AGE_CAP %0d, %s to BG%0d BA%0d", cap, kinds[kind], age_bg, age_ba));

    gen_stop = 0;
    fork
      age_stream(kind == AGE_READ);
    join_none
    wait_clocks(env.rnd(200, 400));

    pos = dram.log.size();
    for (int round = 0; round < AGE_ROUNDS; round++) begin
      scd_tb_txn t;
      bit [39:0] a;
      a = loc_addr(0, age_bg, age_ba, env.rnd(0, 65535), env.rnd(0, 127));
      case (kind)
        AGE_FULL:    t = env.make_write(0, 1, a, 1);
        AGE_PARTIAL: t = env.make_write(0, 1, a + 32 * env.rnd(0, 1), 0);
        default:     t = env.make_read(0, 1, a, 1);
      endcase
      env.push(t);
      sched_reqs.push_back(t);
      age_tested.push_back(t);
      age_wait_served(t, pos);
      wait_clocks(env.rnd(20, 100));
    end
    gen_stop = 1;
    drain();
    settle(100);
  endtask

  // ==========================================================================
  // Merge reads
  // ==========================================================================
  // A RD is matched to the oldest partial write of its line that was
  // inserted before it and has no merge read yet, as sched_match matches
  // column commands to requests
  longint age_merge_ck[$];

  function automatic void age_match_merges();
    int idx_of[longint][$];
    int open_row[4][4];
    age_merge_ck.delete();
    foreach (open_row[g, b]) open_row[g][b] = -1;
    foreach (sched_reqs[i]) begin
      age_merge_ck.push_back(NEVER);
      if (sched_reqs[i].write && sched_reqs[i].len == 0) begin
        dram_loc_t loc;
        longint key;
        int pos;
        loc = map_line(env.cfg, sched_reqs[i].addr[39:6]);
        key = sched_key(0, loc.bg, loc.ba, loc.row, loc.col >> 3);
        pos = idx_of[key].size();
        while (pos > 0 && sched_ins[idx_of[key][pos - 1]] > sched_ins[i]) pos--;
        idx_of[key].insert(pos, i);
      end
    end

    foreach (dram.log[n]) begin
      cmd_rec_t c;
      c = dram.log[n];
      if (c.rank != 0) continue;
      case (c.cmd)
        DEV_ACT:  open_row[c.bg][c.ba] = c.row;
        DEV_PRE:  open_row[c.bg][c.ba] = -1;
        DEV_PREA: foreach (open_row[g, b]) open_row[g][b] = -1;
        DEV_RD, DEV_WR: begin
          longint key;
          key = sched_key(0, c.bg, c.ba, open_row[c.bg][c.ba], c.col >> 3);
          if (c.cmd == DEV_RD && idx_of.exists(key) && idx_of[key].size() != 0 &&
              sched_ck(sched_ins[idx_of[key][0]]) < c.t) begin
            age_merge_ck[idx_of[key][0]] = c.t;
            idx_of[key].delete(0);
          end
          if (c.ap) open_row[c.bg][c.ba] = -1;
        end
        default: ;
      endcase
    end
  endfunction

  // Column command of a request in the read or the write direction
  function automatic longint age_dir_ck(int j, bit read_dir);
    if (!sched_reqs[j].write) return read_dir ? sched_col_ck[j] : NEVER;
    if (!read_dir) return sched_col_ck[j];
    return sched_reqs[j].len == 0 ? age_merge_ck[j] : NEVER;
  endfunction

  // ==========================================================================
  // Age bound of a tested request
  // ==========================================================================
  // A request inserted in clock I has waited AGE_CAP clocks, and is late, in
  // clock L = I + 1 + AGE_CAP. It is judged from L + 2, because its bank
  // reservation and the candidate register take one clock each. From then
  // on only the older requests of its direction still waiting go ahead of
  // it, so it is placed within the runs of its direction that they fill, at
  // least 8 column commands each. At most 8 column commands of the other
  // direction come before each of those runs. Every one of these commands
  // and the request's own is costed one activate cycle of a bank up to the
  // column command and one read return (FAIR + RETURN of the age bound),
  // and each REF in the wait adds its rank hold, which the bound does not
  // count. After a merge read, its write needs the merge data, a run of 8
  // reads before the bus turns for it and its own command, so 10 units more.
  function automatic void age_bound(input int index, output longint first_ck, output longint bound_first,
                                    output longint bound_last, output int older);
    int unit, hold, runs;
    bit merge, read_dir;
    longint judge, last_ck;
    unit     = sched_ceil4(env.cfg.trc + env.cfg.trcd) + sched_ceil4(env.cfg.rdlat());
    hold     = sched_ceil4(env.cfg.tras + env.cfg.trp + env.cfg.trfc1);
    merge    = sched_reqs[index].write && sched_reqs[index].len == 0;
    read_dir = !sched_reqs[index].write || merge;
    judge    = sched_ins[index] + 1 + sched_ins_cap[index] + 2;
    first_ck = age_dir_ck(index, read_dir);
    last_ck  = sched_col_ck[index];
    if (first_ck == NEVER || last_ck == NEVER)
      env.error($sformatf("no %s found for %s inserted at clock %0d",
                          first_ck == NEVER && merge ? "merge RD" : "column command", sched_reqs[index].describe(),
                          sched_ins[index]));

    older = 0;
    foreach (sched_reqs[j]) begin
      longint dir_ck;
      if (j == index || sched_ins[j] >= sched_ins[index]) continue;
      dir_ck = age_dir_ck(j, read_dir);
      if (dir_ck != NEVER && dir_ck > sched_ck(judge)) older++;
    end
    runs        = (older + 8) / 8;
    bound_first = judge + (older + 1 + 8 * runs) * unit + sched_refs(sched_ck(sched_ins[index]), first_ck) * hold;
    bound_last  = judge + (older + 1 + 8 * runs + (merge ? 10 : 0)) * unit +
                  sched_refs(sched_ck(sched_ins[index]), last_ck) * hold;
  endfunction

  // Every request is held to its bound. The tested ones are printed with
  // what was placed around them.
  function automatic void age_check(string what);
    bit tested[int];
    int bad, competed, stream_bad, stream_checked;
    longint stream_margin;
    string first_bad, stream_first_bad;
    bad              = 0;
    competed         = 0;
    stream_bad       = 0;
    stream_checked   = 0;
    stream_margin    = FOREVER;
    first_bad        = "";
    stream_first_bad = "";
    age_match_merges();
    foreach (sched_reqs[i])
      foreach (age_tested[k]) if (sched_reqs[i] == age_tested[k]) tested[i] = 1;

    foreach (sched_reqs[index]) begin
      scd_tb_txn t;
      dram_loc_t loc;
      longint ins, late, act_ck, first_ck, last_ck, bound_first, bound_last;
      int older, ahead, acts_ahead;
      bit merge;
      string round;

      t       = sched_reqs[index];
      merge   = t.write && t.len == 0;
      ins     = sched_ins[index];
      late    = ins + 1 + sched_ins_cap[index];
      last_ck = sched_col_ck[index];
      age_bound(index, first_ck, bound_first, bound_last, older);

      if (!tested.exists(index)) begin
        stream_checked++;
        if (bound_last - sched_clock(last_ck) < stream_margin) stream_margin = bound_last - sched_clock(last_ck);
        if (sched_clock(first_ck) > bound_first || sched_clock(last_ck) > bound_last) begin
          stream_bad++;
          if (stream_first_bad == "")
            stream_first_bad = $sformatf("%s inserted at clock %0d with SCH0.AGE_CAP %0d, %0d older requests of its direction waiting 2 clocks after it was late, placed at clock %0d%s, bound clock %0d%s",
                                         t.describe(), ins, sched_ins_cap[index], older, sched_clock(first_ck),
                                         merge ? " (merge RD)" : "", bound_first,
                                         merge ? $sformatf(", WR at clock %0d, bound clock %0d", sched_clock(last_ck),
                                                           bound_last) : "");
        end
        continue;
      end

      // first activate of the tested row
      loc    = map_line(env.cfg, t.addr[39:6]);
      act_ck = NEVER;
      foreach (dram.log[n])
        if (dram.log[n].rank == 0 && dram.log[n].cmd == DEV_ACT && dram.log[n].t > sched_ck(ins) &&
            dram.log[n].bg == loc.bg && dram.log[n].ba == loc.ba && dram.log[n].row == loc.row) begin
          act_ck = dram.log[n].t;
          break;
        end

      // younger requests placed ahead, and activates of other banks
      ahead      = 0;
      acts_ahead = 0;
      foreach (sched_reqs[j]) begin
        longint any_ck;
        if (sched_ins[j] <= ins) continue;
        any_ck = sched_col_ck[j];
        if (age_merge_ck[j] != NEVER && (any_ck == NEVER || age_merge_ck[j] < any_ck)) any_ck = age_merge_ck[j];
        if (any_ck != NEVER && any_ck < first_ck) ahead++;
      end
      foreach (dram.log[n])
        if (dram.log[n].rank == 0 && dram.log[n].cmd == DEV_ACT && dram.log[n].t > sched_ck(late + 2) &&
            dram.log[n].t < act_ck && (dram.log[n].bg != loc.bg || dram.log[n].ba != loc.ba))
          acts_ahead++;
      if (ahead != 0 || older != 0) competed++;

      round = $sformatf("%s, SCH0.AGE_CAP %0d: %s accepted at clock %0d, inserted at clock %0d, late from clock %0d, %0d older requests of its direction waiting 2 clocks later, ACT of BG%0d BA%0d row 0x%0h at CK %0d (%0d clocks after acceptance, %0d ACTs of other banks after the request was late), ",
                        what, sched_ins_cap[index], t.describe(), t.t_issue, ins, late, older, loc.bg, loc.ba,
                        loc.row, act_ck, sched_clock(act_ck) - t.t_issue, acts_ahead);
      if (merge)
        round = {round, $sformatf("merge RD at CK %0d (clock %0d, %0d clocks after the insert, bound clock %0d), ",
                                  first_ck, sched_clock(first_ck), sched_clock(first_ck) - ins, bound_first)};
      round = {round, $sformatf("%s at CK %0d (clock %0d, %0d clocks after the insert, bound clock %0d), %0d younger requests placed ahead, %0d REF",
                                t.write ? "WR" : "RD", last_ck, sched_clock(last_ck), sched_clock(last_ck) - ins,
                                bound_last, ahead, sched_refs(sched_ck(ins), last_ck))};
      env.note(round);
      if (sched_clock(first_ck) > bound_first || sched_clock(last_ck) > bound_last) begin
        bad++;
        if (first_bad == "") first_bad = round;
      end
    end
    env.note($sformatf("%s: %0d requests of ports 1 to 3 checked, least margin %0d clocks", what, stream_checked,
                       stream_margin));

    if (competed == 0)
      env.error($sformatf("%s: no tested request met an older one still waiting or a younger one placed ahead", what));
    if (bad != 0)
      env.error($sformatf("age bound exceeded by %0d of %0d tested requests, first: %s", bad, age_tested.size(),
                          first_bad));
    if (stream_bad != 0)
      env.error($sformatf("%s: age bound exceeded by %0d of %0d requests of ports 1 to 3, first: %s", what, stream_bad,
                          stream_checked, stream_first_bad));
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic age_late(input int kind, input string what);
    env.cfg.enable_build_features();
    env.cfg.age_cap = 128;
    dram.log_en = 1;
    bring_up();
    sched_reqs.delete();
    sched_cap_from.delete();
    sched_cap.delete();
    age_tested.delete();
    sched_set_cap(env.cfg.age_cap);
    sched_watch_inserts();

    age_phase(128, kind);
    age_phase(256, kind);

    sched_match();
    age_check(what);
  endtask

  task automatic test_late_merge_read();
    require_build(env.cfg.build_ecc, "ECC");
    age_late(AGE_PARTIAL, "merge reads");
  endtask

  task automatic test_late_write_miss();
    age_late(AGE_FULL, "full writes");
  endtask

  task automatic test_late_read_merges();
    require_build(env.cfg.build_ecc, "ECC");
    age_late(AGE_READ, "reads");
  endtask

  `SCD_TB_TEST(late_merge_read,  test_late_merge_read())
  `SCD_TB_TEST(late_write_miss,  test_late_write_miss())
  `SCD_TB_TEST(late_read_merges, test_late_read_merges())
