// ============================================================================
// scd_tb_tests_probe.svh : column spacing and PDA wait rules of timing
// ============================================================================

  // ==========================================================================
  // Test: column spacing across a change of direction
  // ==========================================================================
  // CL equals CWL, so the smallest legal read-to-write gap is RL + BL/2 -
  // WL + 2 = 6 CK, below tCCD_L. tWTR_S and tWTR_L keep their DDR4-3200
  // minimums of 4 and 12 CK. The second phase raises tCCD_S to 7 and
  // tCCD_L to 10, so RTW is below both. Reads and full-line writes go to
  // 32 lines of one open row in every bank group, with a low write
  // watermark so that the queues turn often. Every column command must be
  // tCCD_S after the previous one and tCCD_L after the previous one of its
  // bank group, as the device model also checks.
  task automatic probe_ccd_phase(input int tccd_s, input int tccd_l);
    bit [39:0] lines[$];
    int made, turns[2][2], min_gap[2][2];
    longint last_t, last_bg_t[4];
    int last_write, last_bg;
    string names[2];
    env.cfg.enable_build_features();
    env.cfg.cl      = 20;
    env.cfg.cwl     = 20;
    env.cfg.tccd_s  = tccd_s;
    env.cfg.tccd_l  = tccd_l;
    env.cfg.page_to = 4000;
    env.cfg.wr_hi   = 4;
    env.cfg.wr_lo   = 1;
    bring_up();
    if (env.cfg.trtw != env.cfg.rl() + 4 - env.cfg.wl() + 2)
      env.error($sformatf("RTW programmed %0d CK, the smallest legal value is %0d", env.cfg.trtw,
                          env.cfg.rl() + 4 - env.cfg.wl() + 2));
    for (int bg = 0; bg < 4; bg++)
      for (int col = 0; col < 8; col++) lines.push_back(loc_addr(0, bg, 1, 20, col));
    write_lines(lines);

    dram.log.delete();
    dram.log_en = 1;
    made = 0;
    while (made < 800) begin
      scd_tb_txn t;
      int p;
      p = made % 4;
      if (env.rd_q[p].size() + env.wr_q[p].size() + env.rd_open[p] + env.wr_open[p] >= 4) begin
        @(posedge clk);
        continue;
      end
      if (env.coin(50)) begin
        t = env.make_read(p, env.rnd(0, 7), lines[env.rnd(0, lines.size() - 1)], 1);
      end else begin
        t = env.make_write(p, env.rnd(0, 7), lines[env.rnd(0, lines.size() - 1)], 1);
        if (!lines_free(t)) begin
          @(posedge clk);
          continue;
        end
      end
      env.push(t);
      made++;
      if (env.coin(5)) wait_clocks(env.rnd(1, 40));
    end
    drain();
    settle(300);
    dram.log_en = 0;

    // turns[from write][same group]
    foreach (turns[w, s]) begin
      turns[w][s]   = 0;
      min_gap[w][s] = 1000000;
    end
    last_t = NEVER;
    foreach (last_bg_t[g]) last_bg_t[g] = NEVER;
    last_write = 0;
    last_bg    = 0;
    foreach (dram.log[i]) begin
      cmd_rec_t c;
      int write, same;
      c = dram.log[i];
      if (c.rank != 0 || (c.cmd != DEV_RD && c.cmd != DEV_WR)) continue;
      write = c.cmd == DEV_WR;
      if (last_t != NEVER) begin
        same = c.bg == last_bg;
        if (c.t - last_t < (same ? tccd_l : tccd_s))
          env.error($sformatf("%s at CK %0d %0d CK after the %s at CK %0d, %s is %0d CK", c.cmd.name(), c.t,
                              c.t - last_t, last_write ? "WR" : "RD", last_t, same ? "tCCD_L" : "tCCD_S",
                              same ? tccd_l : tccd_s));
        if (write != last_write) begin
          turns[last_write][same]++;
          if (c.t - last_t < min_gap[last_write][same]) min_gap[last_write][same] = c.t - last_t;
        end
      end
      if (last_bg_t[c.bg] != NEVER && c.t - last_bg_t[c.bg] < tccd_l)
        env.error($sformatf("%s at CK %0d %0d CK after the last column command of bank group %0d, tCCD_L is %0d CK",
                            c.cmd.name(), c.t, c.t - last_bg_t[c.bg], c.bg, tccd_l));
      last_t          = c.t;
      last_bg_t[c.bg] = c.t;
      last_write      = write;
      last_bg         = c.bg;
    end

    names = '{"RD to WR", "WR to RD"};
    for (int w = 0; w < 2; w++)
      for (int s = 0; s < 2; s++)
        env.note($sformatf("tCCD_S %0d, tCCD_L %0d, RTW %0d: %s, %s bank group: %0d turns, closest %0d CK", tccd_s,
                           tccd_l, env.cfg.trtw, names[w], s ? "same" : "another", turns[w][s], min_gap[w][s]));

    // The read-to-write turns must reach their limit, or the rule was not
    // probed
    if (turns[0][1] == 0 || min_gap[0][1] > (tccd_l > env.cfg.trtw ? tccd_l : env.cfg.trtw) + 4)
      env.error($sformatf("no WR within 4 CK of its limit after a RD of its bank group (%0d turns, closest %0d CK)",
                          turns[0][1], min_gap[0][1]));
    if (turns[0][0] == 0 || min_gap[0][0] > (tccd_s > env.cfg.trtw ? tccd_s : env.cfg.trtw) + 4)
      env.error($sformatf("no WR within 4 CK of its limit after a RD of another bank group (%0d turns, closest %0d CK)",
                          turns[0][0], min_gap[0][0]));
    if (turns[1][0] + turns[1][1] == 0) env.error("no RD followed a WR");
  endtask

  task automatic test_probe_ccd_rw();
    env.watchdog = 200000;
    probe_ccd_phase(4, 8);
    probe_ccd_phase(7, 10);
  endtask

  // ==========================================================================
  // Test: commands after a PDA MRS
  // ==========================================================================
  // MRS_BUSY is polled with back-to-back reads, and the next MRS_CMD is
  // written in the clock after it reads clear.
  task automatic probe_mrs_at_once(input int rank, input int index, input bit [17:0] op, input bit pda);
    bit [31:0] v, cmd;
    bit err;
    int polls;
    u_apb.read(`SCD_REG_STATUS, v);
    polls = 0;
    while (v[`SCD_STAT_MRS_BUSY]) begin
      u_apb.read_next(`SCD_REG_STATUS, v);
      if (++polls > 2000) env.error("STATUS.MRS_BUSY still set after 2,000 reads");
    end
    cmd = '0;
    cmd[`SCD_MRS_OPCODE] = op;
    cmd[`SCD_MRS_INDEX]  = index;
    cmd[`SCD_MRS_RANK]   = rank;
    cmd[`SCD_MRS_PDA]    = pda;
    cmd[`SCD_MRS_GO]     = 1'b1;
    u_apb.transfer(1'b1, `SCD_REG_MRS_CMD, cmd, v, err, 1'b1);
    if (err) env.error($sformatf("APB: PSLVERR on the MRS_CMD write 0x%08h", cmd));
  endtask

  // Every command of rank 0 after a PDA MRS waits WL + 4 + tMOD CK, or
  // WL + 5 + tMOD with write CRC. The PDA MRSs are those from the MR3 that
  // sets PDA mode, not included, to the MR3 that clears it.
  function automatic void probe_pda_spacing(int pda_seen);
    longint pda_t, closest;
    int wait_ck, checked;
    bit in_pda;
    wait_ck = env.cfg.wl() + env.cfg.wburst_ck() + env.cfg.tmod;
    pda_t   = NEVER;
    in_pda  = 0;
    checked = 0;
    closest = 1000000;
    foreach (dram.log[i]) begin
      cmd_rec_t c;
      c = dram.log[i];
      if (c.rank != 0) continue;
      if (pda_t != NEVER) begin
        if (c.t - pda_t < wait_ck)
          env.error($sformatf("%s at CK %0d, %0d CK after the PDA MRS at CK %0d, WL + %0d + tMOD is %0d CK",
                              c.cmd.name(), c.t, c.t - pda_t, pda_t, env.cfg.wburst_ck(), wait_ck));
        if (c.t - pda_t < closest) closest = c.t - pda_t;
        checked++;
        pda_t = NEVER;
      end
      if (c.cmd != DEV_MRS) continue;
      if (in_pda) pda_t = c.t;
      if ({c.bg[0], c.ba[1:0]} == 3) in_pda = c.addr[MR3_PDA];
    end
    if (checked != pda_seen)
      env.error($sformatf("%0d commands followed a PDA MRS, %0d PDA MRSs were sent", checked, pda_seen));
    env.note($sformatf("closest command %0d CK after a PDA MRS, WL + %0d + tMOD is %0d CK", closest,
                       env.cfg.wburst_ck(), wait_ck));
  endfunction

  function automatic int probe_mr_writes(int index);
    int n;
    n = 0;
    foreach (dram.log[i])
      if (dram.log[i].rank == 0 && dram.log[i].cmd == DEV_MRS && {dram.log[i].bg[0], dram.log[i].ba[1:0]} == index) n++;
    return n;
  endfunction

  task automatic probe_pda_pass(input bit crc);
    bit [39:0] lines[$];
    scd_tb_txn rds[$];
    bit [17:0] mr3_pda, mr6_a, mr6_b;
    env.cfg.enable_build_features();
    env.cfg.wcrc = crc;
    env.cfg.update_derived();
    bring_up();
    for (int k = 0; k < 24; k++) lines.push_back(rank_line(0, k));
    write_lines(lines);
    dram.log.delete();
    dram.log_en = 1;
    mr3_pda = env.cfg.mr[0][3] | (18'h1 << MR3_PDA);
    mr6_a   = env.cfg.mr[0][6] ^ 18'h00025;
    mr6_b   = env.cfg.mr[0][6] ^ 18'h0000A;
    mrs_cmd(0, 3, mr3_pda, 1'b0);
    if (!dram.pda_mode(0)) env.error("MR3 write with the PDA bit did not reach the devices");

    // reads and writes of the rank wait in PDA mode
    for (int k = 0; k < 16; k++) begin
      scd_tb_txn t;
      t = env.make_read(k % 4, 4, lines[k], 1);
      env.push(t);
      rds.push_back(t);
    end
    for (int k = 16; k < 24; k++) env.push(env.make_write(k % 4, 3, lines[k], 1));

    // PDA MRS, a second PDA MRS at once, the PDA exit at once, and a
    // non-PDA MRS at once
    u_apb.write(`SCD_REG_PDA_MASK, 32'h0A2);
    mrs_go(0, 6, mr6_a, 1'b1);
    u_apb.write(`SCD_REG_PDA_MASK, 32'h104);
    probe_mrs_at_once(0, 6, mr6_b, 1'b1);
    u_apb.write(`SCD_REG_PDA_MASK, 32'h1FF);
    probe_mrs_at_once(0, 3, env.cfg.mr[0][3], 1'b1);
    probe_mrs_at_once(0, 4, env.cfg.mr[0][4], 1'b0);
    poll_status(`SCD_STAT_MRS_BUSY, 1'b0, 400, "MRS_BUSY after the last MRS");
    drain();
    settle(300);
    dram.log_en = 0;

    for (int d = 0; d < 9; d++) begin
      bit [17:0] want;
      want = (d == 1 || d == 5 || d == 7) ? mr6_a : (d == 2 || d == 8) ? mr6_b : env.cfg.mr[0][6];
      if (dram.mr[0][d][6] != want)
        env.error($sformatf("device %0d MR6 0x%05h after the PDA writes, expected 0x%05h", d, dram.mr[0][d][6], want));
    end
    expect_rank_mr(0, 3, env.cfg.mr[0][3], "after the PDA exit");
    if (probe_mr_writes(4) != 1) env.error($sformatf("%0d MRS of MR4 reached rank 0, 1 was sent", probe_mr_writes(4)));
    probe_pda_spacing(3);
    env.note($sformatf("write CRC %0d: PDA wait of %0d CK held, %0d reads and 8 writes waited on PDA mode", crc,
                       env.cfg.wl() + env.cfg.wburst_ck() + env.cfg.tmod, rds.size()));
    // A posted write can still reach the device after its response, and the
    // next pass changes the write CRC setting that the device model uses.
    run_random(20, 50, 3, 0, 0, 0);
    settle(300);
  endtask

  task automatic test_probe_pda_mrs();
    env.watchdog = 200000;
    probe_pda_pass(1'b0);
    if (env.cfg.build_wcrc) probe_pda_pass(1'b1);
  endtask

  `SCD_TB_TEST(probe_ccd_rw,  test_probe_ccd_rw())
  `SCD_TB_TEST(probe_pda_mrs, test_probe_pda_mrs())
