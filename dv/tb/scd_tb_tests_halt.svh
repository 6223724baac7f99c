// ============================================================================
// scd_tb_tests_halt.svh : training and drift under a halt, drift settle wait
// ============================================================================

  localparam bit [11:0] TRN_WAIT1  = 12'h414;
  localparam bit [11:0] DRIFT_CFG1 = 12'h704;

  // The halt takes over once no read is outstanding, and a lost MPR read
  // holds it off for up to TRN_WAIT1.RD_TO (64 clocks). Commands of an ended
  // step are therefore counted from this many clocks after the halt write.
  localparam int HALT_GRACE = 80;

  // ==========================================================================
  // Tap port and MPR exit monitor
  // ==========================================================================
  // Handshake clock of the last PROBE write of each rank, and the checks
  // that a test switches on: PROBE away from 0 written only in MPR mode, and
  // no MR3 write with A2 clear sooner than halt_settle clocks after a PROBE
  // handshake of its rank.
  longint halt_probe_hs[2];
  bit     halt_probe_mpr_en;
  int     halt_probe_outside;
  string  halt_probe_first;
  int     halt_settle;
  bit     halt_settle_note;
  int     halt_log_seen;
  int     halt_exits;
  int     halt_exit_min;

  initial begin
    halt_probe_hs     = '{NEVER, NEVER};
    halt_settle_note  = $test$plusargs("settle_note");
    halt_exit_min     = 1 << 30;
  end

  always @(posedge clk) begin
    if (tap_valid && tap_ready && tap_kind == KIND_PROBE) begin
      halt_probe_hs[tap_rank] = env.cycle;
      if (halt_probe_mpr_en && tap_value != 0 && !dram.mpr_mode(tap_rank)) begin
        if (halt_probe_outside == 0)
          halt_probe_first = $sformatf("PROBE %0d written to rank %0d lane %0d at clock %0d outside MPR mode",
                                       scd_tb_eye::signed8(tap_value), tap_rank, tap_lane, env.cycle);
        halt_probe_outside++;
      end
    end
    if (halt_settle > 0) begin
      for (int i = halt_log_seen; i < dram.log.size(); i++) begin
        cmd_rec_t c;
        longint at, waited;
        c = dram.log[i];
        if (c.cmd != DEV_MRS || {c.bg[0], c.ba} != 3 || c.addr[2] || halt_probe_hs[c.rank] == NEVER) continue;
        at     = (c.t - env.cfg.cmd_lat) / 4;
        waited = at - halt_probe_hs[c.rank];
        halt_exits++;
        if (waited < halt_exit_min) halt_exit_min = waited;
        if (waited < halt_settle) begin
          string msg;
          msg = $sformatf("MR3 with A2 clear placed on rank %0d at clock %0d, %0d clocks after the PROBE handshake at clock %0d, TRN_WAIT1.SETTLE is %0d",
                          c.rank, at, waited, halt_probe_hs[c.rank], halt_settle);
          if (halt_settle_note) env.note({"settle breach noted: ", msg});
          else env.error(msg);
        end
      end
      halt_log_seen = dram.log.size();
    end else begin
      halt_log_seen = dram.log.size();
    end
  end

  // ==========================================================================
  // Common steps
  // ==========================================================================
  // Failed checks are printed as they are found and fail the test together
  // at the end of each phase, so one run shows every rule that was broken.
  int halt_fails;

  function automatic void halt_check(input bit ok, input string what);
    if (ok) return;
    halt_fails++;
    $display("[%0d] HALT CHECK FAILED: %s", env.cycle, what);
  endfunction

  function automatic void halt_verdict(input string phase);
    if (halt_fails != 0)
      env.error($sformatf("%0d halt checks failed by %s, the first printed above", halt_fails, phase));
  endfunction

  function automatic longint ck_clock(longint ck);
    return (ck - env.cfg.cmd_lat) / 4;
  endfunction

  // Commands in the DRAM model's log between two device CK. Power-down entry
  // and exit and NOP are left out, as they are no command of a step.
  function automatic int halt_cmds(input longint from_ck, input longint to_ck, input bit mrs_only,
                                   output string first);
    int n;
    n = 0;
    first = "";
    foreach (dram.log[i]) begin
      cmd_rec_t c;
      c = dram.log[i];
      if (c.t < from_ck || c.t >= to_ck) continue;
      if (c.cmd == DEV_NOP || c.cmd == DEV_PDE || c.cmd == DEV_PDX) continue;
      if (mrs_only && c.cmd != DEV_MRS) continue;
      if (n == 0)
        first = $sformatf("%s to rank %0d at clock %0d, MR%0d opcode 0x%05h", c.cmd.name(), c.rank,
                          ck_clock(c.t), {c.bg[0], c.ba}, c.addr);
      n++;
    end
    return n;
  endfunction

  // The ended step or measurement may finish its last read before the halt
  // takes over, but it places no MRS at all, and nothing reaches the devices
  // from HALT_GRACE clocks after the write until the restart's RESET_n.
  task automatic halt_quiet_check(input longint t_write, input longint to_ck, input string what);
    string first;
    int n;
    n = halt_cmds(4 * t_write + env.cfg.cmd_lat, to_ck, 1, first);
    halt_check(n == 0, $sformatf("%s: %0d MRS placed after the halt write at clock %0d, first %s", what, n, t_write, first));
    n = halt_cmds(4 * (t_write + HALT_GRACE) + env.cfg.cmd_lat, to_ck, 0, first);
    halt_check(n == 0, $sformatf("%s: %0d commands placed from %0d clocks after the halt write until the restart, first %s",
                                 what, n, HALT_GRACE, first));
  endtask

  task automatic halt_poll(input int bit_index, input bit value, input int limit, output bit seen);
    bit [31:0] v;
    seen = 0;
    for (int k = 0; k < limit && !seen; k++) begin
      u_apb.read(`SCD_REG_STATUS, v);
      seen = v[bit_index] == value;
      if (!seen) wait_clocks(8);
    end
  endtask

  // Wait for a tap handshake of one kind and value on rank 0
  task automatic halt_wait_tap(input int kind, input int value, input bit in_vref, input int limit);
    int n;
    n = 0;
    while (!(tap_valid && tap_ready && tap_rank == 0 && tap_kind == kind && tap_value == value &&
             (!in_vref || dram.vref_mode(0)))) begin
      @(posedge clk);
      n++;
      if (n > limit) env.error($sformatf("no tap write of kind %0d and value %0d on rank 0 within %0d clocks", kind, value, limit));
    end
  endtask

  // Taps written after a clock, in the tap log
  function automatic int taps_since(input longint t_clock, input int kind, input bit nonzero_only);
    scd_tb_eye eye;
    int n;
    eye = scd_tb_eye::get();
    n = 0;
    foreach (eye.tap_log[i])
      if (eye.tap_log[i].hs >= t_clock && (kind < 0 || eye.tap_log[i].kind == kind) &&
          (!nonzero_only || eye.tap_log[i].value != 0))
        n++;
    foreach (eye.pend[i])
      if (eye.pend[i].hs >= t_clock && (kind < 0 || eye.pend[i].kind == kind) &&
          (!nonzero_only || eye.pend[i].value != 0))
        n++;
    return n;
  endfunction

  // Reads taken on AXI after the TRAIN_START write may be granted only once
  // training has finished, so none of them can end OKAY before the halt. A
  // read taken in the first four clocks after the write is left out, to
  // allow for the register path to the arbiter.
  function automatic void halt_no_late_grant(input int first, input longint t_start, input longint t_halt,
                                             input string what);
    int n;
    string first_read;
    n = 0;
    for (int i = first; i < dev_list.size(); i++) begin
      scd_tb_txn t;
      t = dev_list[i];
      if (t.write || !t.done || t.t_issue <= t_start + 4 || t.t_done >= t_halt) continue;
      if (t.rresp.size() == 0 || t.rresp[0] != `SCD_RESP_OKAY) continue;
      if (n == 0) first_read = $sformatf("%s taken at clock %0d and ended at clock %0d", t.describe(), t.t_issue, t.t_done);
      n++;
    end
    halt_check(n == 0, $sformatf("%s: %0d reads taken after the TRAIN_START write at clock %0d ended OKAY before the halt, first %s",
                                 what, n, t_start, first_read));
  endfunction

  // CTRL.ABANDON as dev_abandon gives it, except that the requests open at
  // the write must end within limit clocks. A request that stays open is a
  // failed check, and the run goes on to the restart.
  task automatic halt_abandon(input string what, input int limit);
    bit [31:0] v;
    int lost, good, n;
    scd_tb_txn r, w;
    scd_tb_txn ended[$];
    u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_ABANDON);
    dev_poll_status(`SCD_STAT_HALTED, 1'b1, 100, "ABANDON");
    r = env.make_read(0, 9, rank_line(0, 300), 1);
    w = env.make_write(1, 9, rank_line(0, 301), 1);
    env.push(r);
    env.push(w);
    r.slverr = 1;
    w.slverr = 1;
    env.line_writes.delete(w.beat_line(0));
    n = 0;
    while (env.pending() != 0 && n < limit) begin
      @(posedge clk);
      n++;
    end
    halt_check(env.pending() == 0, $sformatf("%s: %0d requests still open %0d clocks after the ABANDON,%s", what,
                                             env.pending(), limit, env.open_summary()));
    ended.delete();
    foreach (dev_list[i]) if (dev_list[i].done) ended.push_back(dev_list[i]);
    dev_check_ended(ended, lost, good);
    env.note($sformatf("%s: %0d of %0d requests ended in the halt, %0d reads SLVERR, %0d reads OKAY", what,
                       ended.size(), dev_list.size(), lost, good));
    u_apb.read(`SCD_REG_STATUS, v);
    halt_check(v[`SCD_STAT_HALTED], $sformatf("%s: STATUS 0x%08h, HALTED clear before the restart", what, v));
  endtask

  // A request that the halt left open must still end after the restart.
  task automatic halt_all_ended(input int limit, input string what);
    int n;
    n = 0;
    while (env.pending() != 0 && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (env.pending() != 0) env.error($sformatf("%s: %0d requests never ended,%s", what, env.pending(), env.open_summary()));
  endtask

  // ==========================================================================
  // Training ended by a halt
  // ==========================================================================
  typedef struct {
    int wlvl[LANES];
    int gate[LANES];
    int wdq[LANES];
    int rdq[LANES][8];
    bit [31:0] fail[4];
  } halt_train_rec_t;

  task automatic halt_train_snapshot(output halt_train_rec_t s);
    scd_tb_eye eye;
    eye = scd_tb_eye::get();
    for (int l = 0; l < LANES; l++) begin
      s.wlvl[l] = eye.wlvl[0][l];
      s.gate[l] = eye.gate[0][l];
      s.wdq[l]  = eye.wdq[0][l];
      for (int b = 0; b < 8; b++) s.rdq[l][b] = eye.rdq[0][l][b];
    end
    for (int step = 0; step < 4; step++) u_apb.read(fail_addr(0, step), s.fail[step]);
  endtask

  // Boot training of rank 0 with clean planted eyes: every step passes at
  // the first sweep and every delay lands on its planted centre.
  task automatic halt_train_passed(input longint t_restart, input string what);
    scd_tb_eye eye;
    bit [31:0] v;
    int sweeps, first_kind;
    longint first_t;
    eye = scd_tb_eye::get();
    for (int step = 0; step < 4; step++) begin
      u_apb.read(fail_addr(0, step), v);
      halt_check(v == 0, $sformatf("%s: TRN_FAIL of step %0d reads 0x%08h after boot training", what, step, v));
    end
    read_int(v);
    halt_check(!v[`SCD_INT_TRAIN_FAIL], $sformatf("%s: INT_STATUS 0x%08h shows TRAIN_FAIL", what, v));
    for (int l = 0; l < LANES; l++) begin
      halt_check(iabs(eye.gate[0][l] - eye.gate_centre[0][l]) <= 2,
                 $sformatf("%s: lane %0d GATE tap %0d, planted %0d", what, l, eye.gate[0][l], eye.gate_centre[0][l]));
      halt_check(iabs(eye.wdq[0][l] - eye.wr_centre[0][l]) <= 2,
                 $sformatf("%s: lane %0d WDQ tap %0d, planted %0d", what, l, eye.wdq[0][l], eye.wr_centre[0][l]));
      halt_check(iabs(eye.wlvl[0][l] - eye.wl_edge[0][l]) <= 2,
                 $sformatf("%s: lane %0d WLVL tap %0d, planted edge %0d", what, l, eye.wlvl[0][l], eye.wl_edge[0][l]));
      halt_check(iabs(int'(dram.mr[0][l][6][5:0]) - eye.vref_centre[0][l]) <= 1,
                 $sformatf("%s: device %0d VREFDQ %0d, planted %0d", what, l, dram.mr[0][l][6][5:0], eye.vref_centre[0][l]));
      for (int b = 0; b < 8; b++)
        halt_check(iabs(eye.rdq[0][l][b] - eye.rd_centre[0][l][b]) <= 2,
                   $sformatf("%s: lane %0d bit %0d RDQ tap %0d, planted %0d", what, l, b, eye.rdq[0][l][b],
                             eye.rd_centre[0][l][b]));
    end

    // The run starts from its first step. RDOFS and PROBE are cleared ahead
    // of it, so the first tap of a step kind must be a WLVL tap, and every
    // step is swept once.
    first_kind = -1;
    first_t    = 0;
    sweeps     = 0;
    foreach (eye.tap_log[i]) begin
      tap_rec_t t;
      t = eye.tap_log[i];
      if (t.hs < t_restart || t.rank != 0) continue;
      if (first_kind < 0 && t.kind <= KIND_WDQ) begin
        first_kind = t.kind;
        first_t    = t.hs;
      end
      if (t.kind == KIND_WLVL && t.lane == ALL && t.value == 0) sweeps++;
    end
    halt_check(first_kind == KIND_WLVL, $sformatf("%s: the first step tap after the restart is of kind %0d at clock %0d, WLVL expected",
                                                  what, first_kind, first_t));
    halt_check(sweeps == 1, $sformatf("%s: %0d WLVL sweeps after the restart, one run of one sweep expected", what, sweeps));
  endtask

  // The first MRS after the restart's ZQCL on rank 0 enters write leveling.
  function automatic void halt_first_mode(input longint restart_ck, input string what);
    longint zq;
    bit found;
    zq = NEVER;
    found = 0;
    foreach (dram.log[i]) begin
      cmd_rec_t c;
      c = dram.log[i];
      if (c.t < restart_ck || c.rank != 0) continue;
      if (zq == NEVER) begin
        if (c.cmd == DEV_ZQCL) zq = c.t;
        continue;
      end
      if (c.cmd == DEV_PREA || c.cmd == DEV_PRE || c.cmd == DEV_REF || c.cmd == DEV_NOP ||
          c.cmd == DEV_PDE || c.cmd == DEV_PDX)
        continue;
      halt_check(c.cmd == DEV_MRS && {c.bg[0], c.ba} == 1 && c.addr[7],
                 $sformatf("%s: the first command of rank 0 after the restart's ZQCL is %s MR%0d 0x%05h at clock %0d, the write leveling entry expected",
                           what, c.cmd.name(), {c.bg[0], c.ba}, c.addr, ck_clock(c.t)));
      found = 1;
      break;
    end
    halt_check(found, $sformatf("%s: no command of rank 0 after the restart's ZQCL", what));
  endfunction

  task automatic test_dev_halt_train();
    scd_tb_eye eye;
    halt_train_rec_t prior, later;
    bit [31:0] v;
    bit seen;
    longint t_write, t_start, t_restart, wdq_ck;
    bit [31:0] init_status;
    bit init_read;
    int lost, good, first_late;
    eye = scd_tb_eye::get();
    env.watchdog    = 1500000;
    env.stall_limit = 200000;
    env.cfg.enable_build_features();
    env.cfg.two_ranks = 0;
    env.cfg.mirror    = 0;
    dram.log_en    = 1;
    eye.enable     = 1;
    eye.noise_pct  = 0;
    eye.clear_taps();
    eye.plant(env.cfg.mr[0][6][5:0]);
    eye.tap_log.delete();
    eye.tap_log_en = 1;
    bring_up_trained(1, 4'hF, 32'h023F0437);
    u_apb.write(`SCD_REG_INT_ENABLE, 32'h0);
    u_apb.write(`SCD_REG_INT_STATUS, 32'hFFFF_FFFF);
    halt_train_passed(0, "boot training");
    halt_verdict("the first boot training");

    // ------------------------------------------------------------------------
    // ABANDON in the GATE sweep of a run started under traffic
    // ------------------------------------------------------------------------
    halt_train_snapshot(prior);
    dev_list.delete();
    dev_traffic(0, 48, 50);
    dev_all_taken(4000);
    u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_TRAIN_START);
    t_start = env.cycle;
    first_late = dev_list.size();
    // Reads of a second batch, and of a third once the GATE sweep runs, wait
    // while training runs. Any of them still not taken at the halt ends with
    // SLVERR, as a read may.
    dev_traffic(0, 16, 100);
    halt_wait_tap(KIND_GATE, 8, 0, 200000);
    dev_traffic(0, 8, 100);
    halt_wait_tap(KIND_GATE, 24, 0, 200000);
    wait_clocks(env.rnd(0, 8));
    t_write = env.cycle;
    env.note($sformatf("ABANDON in the GATE sweep at clock %0d, GATE tap %0d, %0d requests open", t_write,
                       eye.gate[0][0], env.pending()));
    halt_abandon("training ended in the GATE sweep", 3000);
    halt_no_late_grant(first_late, t_start, t_write, "GATE sweep ended by ABANDON");

    halt_poll(`SCD_STAT_TRAIN_BUSY, 1'b0, 100, seen);
    halt_check(seen, "STATUS.TRAIN_BUSY still set in the halt");
    u_apb.read(`SCD_REG_STATUS, v);
    halt_check(!v[`SCD_STAT_TRAIN_DONE], $sformatf("STATUS 0x%08h: TRAIN_DONE set after an ended run", v));
    wait_clocks(100);
    halt_train_snapshot(later);
    for (int l = 0; l < LANES; l++)
      halt_check(later.gate[l] == prior.gate[l],
                 $sformatf("lane %0d GATE tap %0d in the halt, stored result %0d from before the step", l,
                           later.gate[l], prior.gate[l]));
    for (int step = 0; step < 4; step++)
      halt_check(later.fail[step] == prior.fail[step],
                 $sformatf("TRN_FAIL of step %0d 0x%08h in the halt, 0x%08h before the run", step, later.fail[step],
                           prior.fail[step]));
    read_int(v);
    halt_check(!v[`SCD_INT_TRAIN_FAIL], $sformatf("INT_STATUS 0x%08h shows TRAIN_FAIL after the ended step", v));

    // TRAIN_START is ignored while halted
    begin
      longint t_ignored;
      t_ignored = env.cycle;
      u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_TRAIN_START);
      wait_clocks(400);
      u_apb.read(`SCD_REG_STATUS, v);
      halt_check(!v[`SCD_STAT_TRAIN_BUSY], $sformatf("STATUS 0x%08h: TRAIN_BUSY after TRAIN_START in the halt", v));
      halt_check(taps_since(t_ignored, -1, 0) == 0,
                 $sformatf("%0d tap writes after TRAIN_START in the halt", taps_since(t_ignored, -1, 0)));
    end
    halt_quiet_check(t_write, dev_now(), "GATE sweep ended by ABANDON");

    // A failed check of the halt is reported with those of the restart, so
    // that one run shows both.
    dev_reinit("training ended in the GATE sweep", 1, 18'h3FFC0);
    t_restart = ck_clock(dram.reset_rise_t);
    halt_quiet_check(t_write, dram.reset_fall_t, "GATE sweep ended by ABANDON");
    halt_first_mode(dram.reset_rise_t, "restart after the GATE sweep");
    halt_train_passed(t_restart, "restart after the GATE sweep");
    halt_all_ended(3000, "requests open at the ABANDON");
    wait_clocks(500);
    u_apb.read(`SCD_REG_STATUS, v);
    halt_check(!v[`SCD_STAT_TRAIN_BUSY] && v[`SCD_STAT_TRAIN_DONE],
               $sformatf("STATUS 0x%08h 500 clocks after boot training, a second run follows the ignored TRAIN_START", v));
    halt_verdict("the halt of the GATE sweep and the boot training after it");
    eye.data_samples  = 0;
    eye.data_misses   = 0;
    env.last_progress = env.cycle;
    dev_traffic_after(40);
    halt_check(eye.data_misses == 0, $sformatf("%0d of %0d data samples outside the eyes after the restart",
                                               eye.data_misses, eye.data_samples));
    halt_verdict("traffic after the GATE sweep");

    // ------------------------------------------------------------------------
    // INIT_START in the write centering sweep of the VREF step
    // ------------------------------------------------------------------------
    halt_train_snapshot(prior);
    dev_list.delete();
    dev_traffic(0, 48, 50);
    dev_all_taken(4000);
    u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_TRAIN_START);
    halt_wait_tap(KIND_WDQ, 30, 1, 200000);
    wait_clocks(env.rnd(0, 8));
    u_apb.write(`SCD_REG_INT_STATUS, 32'h1 << `SCD_INT_INIT_DONE);
    t_write = env.cycle;
    env.note($sformatf("INIT_START in the VREF step at clock %0d, WDQ tap %0d, %0d requests open", t_write,
                       eye.wdq[0][0], env.pending()));
    // The ended step is judged when the restart has initialized the devices,
    // before boot training can reach its taps again.
    wdq_ck    = NEVER;
    init_read = 0;
    fork
      begin
        while (!(dram.reset_fall_t > 4 * t_write && dram.init_complete(0))) @(posedge clk);
        wdq_ck = env.cycle;
        halt_quiet_check(t_write, dram.reset_fall_t, "VREF step ended by INIT_START");
        for (int l = 0; l < LANES; l++)
          halt_check(eye.wdq[0][l] == prior.wdq[l],
                     $sformatf("lane %0d WDQ tap %0d when the restart initialized, stored result %0d from before the step",
                               l, eye.wdq[0][l], prior.wdq[l]));
        // Training waits for INIT_DONE, tZQinit after this ZQCL, so neither
        // training flag may be set yet.
        u_apb.read(`SCD_REG_STATUS, init_status);
        init_read = 1;
        halt_check(!init_status[`SCD_STAT_TRAIN_BUSY] && !init_status[`SCD_STAT_TRAIN_DONE],
                   $sformatf("STATUS 0x%08h as the restart initializes, TRAIN_BUSY and TRAIN_DONE clear expected",
                             init_status));
        halt_verdict("the restart's initialization after the VREF step");
      end
    join_none
    u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_INIT_START);
    drain();
    // The read above and the polls below share the APB master.
    while (!init_read) @(posedge clk);

    // INIT_START closes the grants, so a line that training held there is
    // granted after the restart and reads undefined data
    dev_check_ended(dev_list, lost, good, (dram.reset_fall_t > 4 * t_write) ? ck_clock(dram.reset_fall_t) : NEVER);
    env.note($sformatf("INIT_START in the VREF step: %0d requests ended, %0d reads SLVERR, %0d reads OKAY",
                       dev_list.size(), lost, good));
    halt_poll(`SCD_STAT_HALTED, 1'b0, 400, seen);
    halt_check(seen, "STATUS.HALTED not cleared by the restart");
    dev_reinit("training ended in the VREF step", 0, 18'h3FFC0);
    t_restart = ck_clock(dram.reset_rise_t);
    halt_check(wdq_ck != NEVER, "the restart's initialization was not seen");
    halt_quiet_check(t_write, dram.reset_fall_t, "VREF step ended by INIT_START");
    halt_first_mode(dram.reset_rise_t, "restart after the VREF step");
    halt_train_passed(t_restart, "restart after the VREF step");
    halt_verdict("boot training after the VREF step");
    eye.data_samples  = 0;
    eye.data_misses   = 0;
    env.last_progress = env.cycle;
    dev_traffic_after(60);
    halt_check(eye.data_misses == 0, $sformatf("%0d of %0d data samples outside the eyes after the restart",
                                               eye.data_misses, eye.data_samples));
    halt_verdict("traffic after the VREF step");
  endtask

  // ==========================================================================
  // Drift measurement ended by INIT_START
  // ==========================================================================
  // Round 0 retrains DESKEW of rank 0 after the restart, and round 1 has
  // training off, so that only drift's own PROBE clear protects the reads.
  task automatic test_dev_halt_drift();
    scd_tb_eye eye;
    bit [31:0] v;
    bit seen;
    int lost, good, n, n_init;
    int rdofs_before[LANES];
    longint t_write, t_init;
    eye = scd_tb_eye::get();
    env.watchdog    = 600000;
    env.stall_limit = 60000;
    bring_up_drift(4, 1);
    dram.log_en = 1;
    eye.tap_log.delete();
    eye.tap_log_en = 1;
    u_apb.write(`SCD_REG_INT_ENABLE, 32'h0);
    u_apb.write(`SCD_REG_INT_STATUS, 32'hFFFF_FFFF);

    for (int round = 0; round < 2; round++) begin
      string what;
      what = (round == 0) ? "drift ended by INIT_START, DESKEW retrained" : "drift ended by INIT_START, training off";
      u_apb.write(TRN_CTRL, (round == 0) ? ((32'h4 << 2) | 32'h1) : 32'h0);

      // RDOFS of four lanes follows a planted offset, so that it stands away
      // from 0 at the halt. DESKEW of round 0 takes the offset into RDQ, so
      // round 1 plants two taps more.
      for (int l = 0; l < 4; l++) eye.drift[0][l] += (l % 2 == 0) ? 2 : -2;
      n = 0;
      while (eye.rdofs[0][0] == 0 || eye.rdofs[0][1] == 0) begin
        wait_clocks(64);
        n += 64;
        if (n > 60000) env.error("drift moved no RDOFS towards the planted offsets");
      end

      // reads and writes of the rank queued behind a measurement
      wait_probe_at(-12, 40000);
      dev_list.delete();
      dev_traffic(0, 24, 60);
      dev_all_taken(4000);
      n = 0;
      while (!(dram.mpr_mode(0) && iabs(eye.probe[0][0]) >= 6)) begin
        @(posedge clk);
        n++;
        if (n > 40000) env.error("no drift measurement with PROBE 6 taps or more from 0");
      end
      for (int l = 0; l < LANES; l++) rdofs_before[l] = eye.rdofs[0][l];
      u_apb.write(`SCD_REG_INT_STATUS, 32'h1 << `SCD_INT_INIT_DONE);
      t_write = env.cycle;
      env.note($sformatf("%s: INIT_START at clock %0d with PROBE %0d, %0d requests open", what, t_write,
                         eye.probe[0][0], env.pending()));
      t_init = NEVER;
      halt_probe_mpr_en = 0;
      // The ended measurement is judged as soon as the restart has
      // initialized the devices, before anything can hide its traces.
      fork
        begin
          while (!(dram.reset_fall_t > 4 * t_write && dram.init_complete(0))) @(posedge clk);
          t_init = env.cycle;
          halt_probe_mpr_en = 1;
          halt_quiet_check(t_write, dram.reset_fall_t, what);
          for (int l = 0; l < LANES; l++) begin
            halt_check(eye.probe[0][l] == 0, $sformatf("%s: lane %0d PROBE %0d when the restart initialized", what, l,
                                                       eye.probe[0][l]));
            halt_check(eye.rdofs[0][l] == rdofs_before[l],
                       $sformatf("%s: lane %0d RDOFS %0d when the restart initialized, %0d at the halt", what, l,
                                 eye.rdofs[0][l], rdofs_before[l]));
          end
          n_init = 0;
          foreach (eye.tap_log[i])
            if (eye.tap_log[i].hs >= t_write && eye.tap_log[i].kind == KIND_RDOFS) n_init++;
          halt_check(n_init == 0, $sformatf("%s: %0d RDOFS writes between the halt and the restart", what, n_init));
          n_init = 0;
          foreach (eye.tap_log[i])
            if (eye.tap_log[i].hs >= t_write + HALT_GRACE && eye.tap_log[i].kind == KIND_PROBE &&
                eye.tap_log[i].value != 0)
              n_init++;
          halt_check(n_init == 0, $sformatf("%s: %0d PROBE writes away from 0 after the halt took over", what, n_init));
          halt_verdict($sformatf("the restart's initialization (%s)", what));
        end
      join_none
      u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_INIT_START);
      drain();
      dev_check_ended(dev_list, lost, good);
      env.note($sformatf("%s: %0d requests ended, %0d reads SLVERR, %0d reads OKAY", what, dev_list.size(), lost, good));
      halt_poll(`SCD_STAT_HALTED, 1'b0, 400, seen);
      halt_check(seen, "STATUS.HALTED not cleared by the restart");
      dev_reinit(what, 0);

      halt_check(t_init != NEVER, $sformatf("%s: the restart's initialization was not seen", what));
      halt_quiet_check(t_write, dram.reset_fall_t, what);
      halt_check(halt_probe_outside == 0, $sformatf("%s: %s", what, halt_probe_first));
      halt_verdict(what);

      // drift measures again once training has finished
      wait_drift_probe(1, 20000);
      halt_check(halt_probe_outside == 0, $sformatf("%s: %s", what, halt_probe_first));

      // traffic after the restart
      eye.data_samples  = 0;
      eye.data_misses   = 0;
      env.last_progress = env.cycle;
      dev_traffic_after(40 + 20 * round);
      halt_check(eye.data_misses == 0, $sformatf("%s: %0d of %0d data samples outside the eye after the restart", what,
                                                 eye.data_misses, eye.data_samples));
      read_int(v);
      halt_check(!v[`SCD_INT_TRAIN_FAIL] && !v[`SCD_INT_RD_TIMING],
                 $sformatf("%s: INT_STATUS 0x%08h after the traffic", what, v));
      halt_check(halt_probe_outside == 0, $sformatf("%s: %s", what, halt_probe_first));
      halt_verdict($sformatf("the traffic after the restart (%s)", what));
      halt_probe_mpr_en = 0;
    end
  endtask

  // ==========================================================================
  // Drift stopped with a long settle time and reads of the rank queued
  // ==========================================================================
  // The PHY applies a tap exactly TRN_WAIT1.SETTLE clocks after its
  // handshake. Each round queues 32 reads of rank 0 while PROBE stands far
  // from 0 and ends the measurement by a training start, a self-refresh
  // request or its own end. Every MPR exit must follow the PROBE handshake
  // by SETTLE clocks, and no queued read may be sampled at the old offset.
  task automatic test_drift_settle_long();
    int settle_clocks;
    scd_tb_eye eye;
    bit [39:0] lines[$];
    scd_tb_txn rds[$];
    bit [31:0] v, status;
    string names[3];
    settle_clocks = 60;
    eye = scd_tb_eye::get();
    require_build(env.cfg.build_drift, "DRIFT_EN=1");
    env.watchdog    = 600000;
    env.stall_limit = 60000;
    env.cfg.enable_build_features();
    env.cfg.drift = 1;
    eye.enable      = 1;
    eye.noise_pct   = 0;
    eye.apply_delay = settle_clocks;
    eye.clear_taps();
    eye.plant(env.cfg.mr[0][6][5:0]);
    bring_up();
    u_apb.write(TRN_WAIT1, {8'h00, 8'(settle_clocks), 8'h40, 8'h40});
    u_apb.write(DRIFT_CFG1, {4'd3, 8'(settle_clocks), 8'h40, 8'h55});
    load_planted_taps(1);
    dram.log_en = 1;
    halt_settle = settle_clocks;
    u_apb.write(DRIFT_CFG, {16'd4, 4'h0, 4'd12, 4'h0, 3'd1, 1'b1});
    u_apb.write(`SCD_REG_INT_ENABLE, 32'h0);
    u_apb.write(TRN_CTRL, (32'h4 << 2) | 32'h1);
    for (int k = 0; k < 32; k++) lines.push_back(rank_line(0, k));
    write_lines(lines);
    eye.data_samples = 0;
    eye.data_misses  = 0;
    names = '{"training start", "self-refresh request", "end of the measurement"};

    for (int round = 0; round < 3; round++) begin
      int exits;
      exits = halt_exits;
      wait_probe_at((round == 1) ? 10 : -12, 40000);
      rds.delete();
      push_reads(lines, rds);
      wait_clocks(8);
      env.note($sformatf("round %0d (%s): 32 reads queued at clock %0d with PROBE %0d", round, names[round],
                         env.cycle, eye.probe[0][0]));
      case (round)
        0: begin
          u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_TRAIN_START);
          wait_train_done(200000);
        end
        1: begin
          u_apb.write(`SCD_REG_CTRL, 32'h1 << `SCD_CTRL_SR_REQ);
          while (!dram.sr[0]) @(posedge clk);
          wait_clocks(200);
          u_apb.write(`SCD_REG_CTRL, 32'h0);
          while (dram.sr[0]) @(posedge clk);
        end
        default: ;
      endcase
      drain();
      if (halt_exits == exits) env.error($sformatf("round %0d: no MPR exit after a PROBE write was seen", round));
      foreach (rds[i])
        if (rds[i].rresp.size() == 0 || rds[i].rresp[0] != `SCD_RESP_OKAY)
          env.error($sformatf("round %0d: queued read did not end OKAY: %s", round, rds[i].describe()));
      env.last_progress = env.cycle;
      rank_traffic(0, 100, 67);
      drain();
      settle(300);
    end

    for (int l = 0; l < LANES; l++)
      for (int b = 0; b < 8; b++)
        if (iabs(eye.rdq[0][l][b] - eye.rd_centre[0][l][b]) > 2)
          env.error($sformatf("lane %0d bit %0d RDQ tap %0d after training at SETTLE %0d, planted %0d", l, b,
                              eye.rdq[0][l][b], settle_clocks, eye.rd_centre[0][l][b]));
    u_apb.read(`SCD_REG_INT_STATUS, v);
    u_apb.read(DRIFT_STATUS, status);
    env.note($sformatf("INT_STATUS 0x%08h, DRIFT_STATUS 0x%08h, %0d MR3 exits, the closest %0d clocks after a PROBE handshake, %0d of %0d data samples outside the eye",
                       v, status, halt_exits, halt_exit_min, eye.data_misses, eye.data_samples));
    if (v[`SCD_INT_RD_TIMING]) env.error("a read fault was raised on the reads of the rank");
    if (v[`SCD_INT_ECC_UE] || v[`SCD_INT_ECC_CE]) env.error("reads of the rank were corrected or failed by ECC");
    if (v[`SCD_INT_TRAIN_FAIL]) env.error("training failed a lane at the long settle time");
    if (eye.data_misses != 0)
      env.error($sformatf("%0d of %0d read samples fell outside the eye", eye.data_misses, eye.data_samples));
  endtask

  `SCD_TB_TEST(dev_halt_train,    test_dev_halt_train())
  `SCD_TB_TEST(dev_halt_drift,    test_dev_halt_drift())
  `SCD_TB_TEST(drift_settle_long, test_drift_settle_long())
